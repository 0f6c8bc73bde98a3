// MPT engine at the reduced layout size
`define SB_SYN_MODULE sb_pnr_mpt
`define SB_SYN_CFG sb_pnr_pkg::CfgMpt
`define SB_SYN_REQ mpt_req_t
`define SB_SYN_RSP mpt_rsp_t
`include "../../tops/sb_syn_engine.svh"
