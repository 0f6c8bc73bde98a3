// CQC engine at the reduced layout size
`define SB_ENGINE_MODULE sb_pnr_cqc
`define SB_ENGINE_CFG sb_pnr_pkg::CfgCqc
`define SB_ENGINE_REQ cqc_req_t
`define SB_ENGINE_RSP cqc_rsp_t
`include "../../../rtl/top/sb_cache_engine.svh"
