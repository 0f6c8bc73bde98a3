// MPT engine alone, as a synthesis top
`define SB_SYN_MODULE sb_syn_mpt
`define SB_SYN_CFG CfgMpt
`define SB_SYN_REQ mpt_req_t
`define SB_SYN_RSP mpt_rsp_t
`include "sb_syn_engine.svh"
