// MTT engine alone, as a synthesis top
`define SB_SYN_MODULE sb_syn_mtt
`define SB_SYN_CFG CfgMtt
`define SB_SYN_REQ mtt_req_t
`define SB_SYN_RSP mtt_rsp_t
`include "sb_syn_engine.svh"
