// Unit harness: the register block with the APB port, the way masks and the
// hit inputs, and every other engine input held idle
module tb_csr
  import sb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    output logic [NumCaches*NumFunctions*4-1:0] way_mask_o,
    input  logic [               NumCaches-1:0] func_hit_valid_i,
    input  logic [     NumCaches*FuncWidth-1:0] func_hit_func_i
);

  // Outputs of the block that these tests do not look at
  // verilator lint_off UNUSEDSIGNAL
  logic      [    NumCaches-1:0][AxiAddrWidth-1:0] table_base;
  logic      [    NumCaches-1:0][            31:0] table_size;
  logic      [NumRequesters-1:0][ WeightWidth-1:0] weight;
  logic      [              7:0]                   pid_reserve;
  logic      [             15:0]                   scrub_interval;
  logic                                            maint_push;
  maint_op_e                                       maint_op;
  logic      [ CacheIdWidth-1:0]                   maint_cache;
  logic      [   IndexWidth-1:0]                   maint_first;
  logic      [   IndexWidth-1:0]                   maint_last;
  logic                                            irq;
  // verilator lint_on UNUSEDSIGNAL

  sb_csr u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .table_base_o    (table_base),
      .table_size_o    (table_size),
      .weight_o        (weight),
      .pid_reserve_o   (pid_reserve),
      .err_valid_i     ('0),
      .err_kind_i      ('0),
      .err_index_i     ('0),
      .count_inc_i     ('0),
      .hint_drop_i     (1'b0),
      .mtt_drop_i      (1'b0),
      .scrub_interval_o(scrub_interval),
      .way_mask_o      (way_mask_o),
      .func_hit_valid_i(func_hit_valid_i),
      .func_hit_func_i (func_hit_func_i),
      .maint_push_o    (maint_push),
      .maint_op_o      (maint_op),
      .maint_cache_o   (maint_cache),
      .maint_first_o   (maint_first),
      .maint_last_o    (maint_last),
      .maint_full_i    (1'b0),
      .maint_count_i   ('0),
      .maint_busy_i    (1'b0),
      .maint_done_i    (1'b0),
      .maint_status_i  (MAINT_OK),
      .irq_o           (irq)
  );

endmodule
