// CQC engine at the reduced layout size
`define SB_SYN_MODULE sb_pnr_cqc
`define SB_SYN_CFG sb_pnr_pkg::CfgCqc
`define SB_SYN_REQ cqc_req_t
`define SB_SYN_RSP cqc_rsp_t
`include "../../tops/sb_syn_engine.svh"
