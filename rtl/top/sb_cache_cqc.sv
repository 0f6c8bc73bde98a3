// The generic cache at the CQC configuration, as a module of its own
`define SB_ENGINE_MODULE sb_cache_cqc
`define SB_ENGINE_CFG CfgCqc
`define SB_ENGINE_REQ cqc_req_t
`define SB_ENGINE_RSP cqc_rsp_t
`include "sb_cache_engine.svh"
