// QPC engine at the reduced layout size
`define SB_SYN_MODULE sb_pnr_qpc
`define SB_SYN_CFG sb_pnr_pkg::CfgQpc
`define SB_SYN_REQ qpc_req_t
`define SB_SYN_RSP qpc_rsp_t
`include "../../tops/sb_syn_engine.svh"
