// The generic cache at the SRQC configuration, as a module of its own
`define SB_ENGINE_MODULE sb_cache_srqc
`define SB_ENGINE_CFG CfgSrqc
`define SB_ENGINE_REQ srqc_req_t
`define SB_ENGINE_RSP srqc_rsp_t
`include "sb_cache_engine.svh"
