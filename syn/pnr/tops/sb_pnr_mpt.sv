// MPT engine at the reduced layout size
`define SB_ENGINE_MODULE sb_pnr_mpt
`define SB_ENGINE_CFG sb_pnr_pkg::CfgMpt
`define SB_ENGINE_REQ mpt_req_t
`define SB_ENGINE_RSP mpt_rsp_t
`include "../../../rtl/top/sb_cache_engine.svh"
