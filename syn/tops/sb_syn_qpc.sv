// QPC engine alone, as a synthesis top
`define SB_SYN_MODULE sb_syn_qpc
`define SB_SYN_CFG CfgQpc
`define SB_SYN_REQ qpc_req_t
`define SB_SYN_RSP qpc_rsp_t
`include "sb_syn_engine.svh"
