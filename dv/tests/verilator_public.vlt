// Internal signals the top-level tests read or write on the Verilator model
`verilator_config

// Ports
public_flat_rw -module "sb_top" -var "*_i"
public_flat_rw -module "sb_top" -var "*_ni"
public_flat_rw -module "sb_top" -var "*_o"
public_flat_rw -module "sb_top" -var "m_axi_*"
public_flat_rw -module "sb_top" -var "s_apb_*"

// Stored words that the ECC tests read and flip
public_flat_rw -module "sb_ram_1r1w" -var "mem_q"
public_flat_rw -module "sb_ram_1rw" -var "mem_q"

// Maintenance grants
public_flat_rd -module "sb_top" -var "maint_req_valid"
public_flat_rd -module "sb_top" -var "maint_req_ready"
public_flat_rd -module "sb_top" -var "maint_req_index"

// Tag pipeline
public_flat_rd -module "sb_tag_pipe" -var "retry_late_valid_o"
public_flat_rd -module "sb_tag_pipe" -var "retry_push_valid_o"
public_flat_rd -module "sb_tag_pipe" -var "lock_drop_o"
public_flat_rd -module "sb_tag_pipe" -var "lock_young_o"
public_flat_rd -module "sb_tag_pipe" -var "lock_force_clear_o"
public_flat_rd -module "sb_tag_pipe" -var "wb_vdata_valid_o"
public_flat_rd -module "sb_tag_pipe" -var "wb_vdata_poison_o"
public_flat_rd -module "sb_tag_pipe" -var "s3_set"
public_flat_rd -module "sb_tag_pipe" -var "s3_way"
public_flat_rd -module "sb_tag_pipe" -var "s3_maint_q"
public_flat_rd -module "sb_pipe_tail" -var "s4_set_q"
public_flat_rd -module "sb_pipe_tail" -var "s4_way_q"
public_flat_rd -module "sb_way_state" -var "tag_lost_flight"

// Write-back slots
public_flat_rd -module "sb_wb_buffer" -var "wb_poisoned_o"

// Data write queue, for the idle candidate check
public_flat_rd -module "sb_dwq" -var "valid_q"
public_flat_rd -module "sb_dwq" -var "set_q"
public_flat_rd -module "sb_dwq" -var "way_q"
public_flat_rd -module "sb_dwq" -var "in_second_q"
public_flat_rd -module "sb_dwq" -var "stage_valid_q"
public_flat_rd -module "sb_dwq" -var "stage_index_q"
public_flat_rd -module "sb_dwq" -var "cand_valid_q"
public_flat_rd -module "sb_dwq" -var "cand_index_q"
public_flat_rd -module "sb_dwq" -var "probe_valid_i"
public_flat_rd -module "sb_dwq" -var "probe_hit_o"
public_flat_rd -module "sb_dwq" -var "probe_set_i"
public_flat_rd -module "sb_dwq" -var "probe_way_i"
public_flat_rd -module "sb_dwq" -var "drain_req_o"
public_flat_rd -module "sb_dwq" -var "idle_take_o"
public_flat_rd -module "sb_dwq" -var "drain_valid_o"
public_flat_rd -module "sb_dwq" -var "drain_set_o"
public_flat_rd -module "sb_dwq" -var "push_valid_i"
public_flat_rd -module "sb_dwq" -var "push_set_i"
public_flat_rd -module "sb_dwq" -var "push_way_i"
public_flat_rd -module "sb_dwq" -var "inst_valid_i"
public_flat_rd -module "sb_dwq" -var "inst_set_i"
public_flat_rd -module "sb_dwq" -var "inst_way_i"
