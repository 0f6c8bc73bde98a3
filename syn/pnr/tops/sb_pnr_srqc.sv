// SRQC engine at the reduced layout size
`define SB_ENGINE_MODULE sb_pnr_srqc
`define SB_ENGINE_CFG sb_pnr_pkg::CfgSrqc
`define SB_ENGINE_REQ srqc_req_t
`define SB_ENGINE_RSP srqc_rsp_t
`include "../../../rtl/top/sb_cache_engine.svh"
