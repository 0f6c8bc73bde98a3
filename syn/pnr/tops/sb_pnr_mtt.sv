// MTT engine at the reduced layout size
`define SB_ENGINE_MODULE sb_pnr_mtt
`define SB_ENGINE_CFG sb_pnr_pkg::CfgMtt
`define SB_ENGINE_REQ mtt_req_t
`define SB_ENGINE_RSP mtt_rsp_t
`include "../../../rtl/top/sb_cache_engine.svh"
