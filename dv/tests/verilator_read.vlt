// Every signal readable, only the ports and the RAM words writable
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

// The rest, for reading
public_flat_rd -module "*" -var "*"
