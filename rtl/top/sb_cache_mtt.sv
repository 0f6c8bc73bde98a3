// The generic cache at the MTT configuration, as a module of its own
`define SB_ENGINE_MODULE sb_cache_mtt
`define SB_ENGINE_CFG CfgMtt
`define SB_ENGINE_REQ mtt_req_t
`define SB_ENGINE_RSP mtt_rsp_t
`include "sb_cache_engine.svh"
