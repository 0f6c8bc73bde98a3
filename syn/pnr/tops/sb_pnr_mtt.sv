// MTT engine at the reduced layout size
`define SB_SYN_MODULE sb_pnr_mtt
`define SB_SYN_CFG sb_pnr_pkg::CfgMtt
`define SB_SYN_REQ mtt_req_t
`define SB_SYN_RSP mtt_rsp_t
`include "../../tops/sb_syn_engine.svh"
