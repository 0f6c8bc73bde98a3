// The generic cache at the QPC configuration, as a module of its own
`define SB_ENGINE_MODULE sb_cache_qpc
`define SB_ENGINE_CFG CfgQpc
`define SB_ENGINE_REQ qpc_req_t
`define SB_ENGINE_RSP qpc_rsp_t
`include "sb_cache_engine.svh"
