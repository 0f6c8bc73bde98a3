// The generic cache at the MPT configuration, as a module of its own
`define SB_ENGINE_MODULE sb_cache_mpt
`define SB_ENGINE_CFG CfgMpt
`define SB_ENGINE_REQ mpt_req_t
`define SB_ENGINE_RSP mpt_rsp_t
`include "sb_cache_engine.svh"
