// SRQC engine at the reduced layout size
`define SB_SYN_MODULE sb_pnr_srqc
`define SB_SYN_CFG sb_pnr_pkg::CfgSrqc
`define SB_SYN_REQ srqc_req_t
`define SB_SYN_RSP srqc_rsp_t
`include "../../tops/sb_syn_engine.svh"
