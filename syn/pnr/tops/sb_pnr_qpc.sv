// QPC engine at the reduced layout size
`define SB_ENGINE_MODULE sb_pnr_qpc
`define SB_ENGINE_CFG sb_pnr_pkg::CfgQpc
`define SB_ENGINE_REQ qpc_req_t
`define SB_ENGINE_RSP qpc_rsp_t
`include "../../../rtl/top/sb_cache_engine.svh"
