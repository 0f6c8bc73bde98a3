// CQC engine alone, as a synthesis top
`define SB_SYN_MODULE sb_syn_cqc
`define SB_SYN_CFG CfgCqc
`define SB_SYN_REQ cqc_req_t
`define SB_SYN_RSP cqc_rsp_t
`include "sb_syn_engine.svh"
