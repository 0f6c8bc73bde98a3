// SRQC engine alone, as a synthesis top
`define SB_SYN_MODULE sb_syn_srqc
`define SB_SYN_CFG CfgSrqc
`define SB_SYN_REQ srqc_req_t
`define SB_SYN_RSP srqc_rsp_t
`include "sb_syn_engine.svh"
