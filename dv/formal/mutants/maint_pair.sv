// Register block and maintenance engine as in sb_top, one side of a pair
module maint_pair
  import sb_pkg::*;
#(
    // Set to queue commands from free inputs instead of the register block,
    // a check that must fail for a fault that the block's refusals hide
    parameter bit Bypass = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // APB and the register block's other inputs
    input logic                                                         psel_i,
    input logic                                                         penable_i,
    input logic                                                         pwrite_i,
    input logic      [                   ApbAddrWidth-1:0]              paddr_i,
    input logic      [                   ApbDataWidth-1:0]              pwdata_i,
    input logic      [NumCaches-1:0][NumErrSources-1:0]                 err_valid_i,
    input err_kind_e [NumCaches-1:0][NumErrSources-1:0]                 err_kind_i,
    input logic      [NumCaches-1:0][NumErrSources-1:0][IndexWidth-1:0] err_index_i,
    input logic      [NumCaches-1:0][  NumCounters-1:0][CountIncBits-1:0] count_inc_i,
    input logic                                                         hint_drop_i,
    input logic                                                         mtt_drop_i,

    // Commands for the bypass
    input logic                                free_valid_i,
    input maint_op_e                           free_op_i,
    input logic      [CacheIdWidth-1:0]        free_cache_i,
    input logic      [  IndexWidth-1:0]        free_first_i,
    input logic      [  IndexWidth-1:0]        free_last_i,

    // The caches
    input  logic [NumCaches-1:0][          31:0] table_size_i,
    output logic [NumCaches-1:0]                 req_valid_o,
    input  logic [NumCaches-1:0]                 req_ready_i,
    output op_e                                  req_op_o,
    output logic [IndexWidth-1:0]                req_index_o,
    input  logic [NumCaches-1:0]                 rsp_valid_i,
    input  logic [NumCaches-1:0]                 rsp_again_i,
    input  logic [NumCaches-1:0][IndexWidth-1:0] rsp_index_i,
    input  logic [NumCaches-1:0]                 wb_busy_i,
    input  logic [NumCaches-1:0]                 wb_err_i,

    // What the engine tells the register block
    output logic                      cmd_full_o,
    output logic [MaintCountBits-1:0] cmd_count_o,
    output logic                      busy_o,
    output logic                      done_valid_o,
    output maint_status_e             done_status_o
);

  logic                    csr_push;
  maint_op_e               csr_op;
  logic [CacheIdWidth-1:0] csr_cache;
  logic [  IndexWidth-1:0] csr_first;
  logic [  IndexWidth-1:0] csr_last;

  sb_csr u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .prdata_o        (),
      .pready_o        (),
      .pslverr_o       (),
      .table_base_o    (),
      .table_size_o    (),
      .weight_o        (),
      .pid_reserve_o   (),
      .err_valid_i     (err_valid_i),
      .err_kind_i      (err_kind_i),
      .err_index_i     (err_index_i),
      .count_inc_i     (count_inc_i),
      .hint_drop_i     (hint_drop_i),
      .mtt_drop_i      (mtt_drop_i),
      .scrub_interval_o(),
      .way_mask_o      (),
      .func_hit_valid_i('0),
      .func_hit_func_i ('0),
      .maint_push_o    (csr_push),
      .maint_op_o      (csr_op),
      .maint_cache_o   (csr_cache),
      .maint_first_o   (csr_first),
      .maint_last_o    (csr_last),
      .maint_full_i    (cmd_full_o),
      .maint_count_i   (cmd_count_o),
      .maint_busy_i    (busy_o),
      .maint_done_i    (done_valid_o),
      .maint_status_i  (done_status_o),
      .irq_o           ()
  );

  // The bypass keeps to the queue's room, as the register block does
  logic                    cmd_valid;
  maint_op_e               cmd_op;
  logic [CacheIdWidth-1:0] cmd_cache;
  logic [  IndexWidth-1:0] cmd_first;
  logic [  IndexWidth-1:0] cmd_last;

  assign cmd_valid = Bypass ? free_valid_i && !cmd_full_o : csr_push;
  assign cmd_op    = Bypass ? free_op_i : csr_op;
  assign cmd_cache = Bypass ? free_cache_i : csr_cache;
  assign cmd_first = Bypass ? free_first_i : csr_first;
  assign cmd_last  = Bypass ? free_last_i : csr_last;

  sb_maint u_engine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (cmd_valid),
      .cmd_op_i     (cmd_op),
      .cmd_cache_i  (cmd_cache),
      .cmd_first_i  (cmd_first),
      .cmd_last_i   (cmd_last),
      .cmd_full_o   (cmd_full_o),
      .cmd_count_o  (cmd_count_o),
      .busy_o       (busy_o),
      .done_valid_o (done_valid_o),
      .done_status_o(done_status_o),
      .table_size_i (table_size_i),
      .req_valid_o  (req_valid_o),
      .req_ready_i  (req_ready_i),
      .req_op_o     (req_op_o),
      .req_index_o  (req_index_o),
      .rsp_valid_i  (rsp_valid_i),
      .rsp_again_i  (rsp_again_i),
      .rsp_index_i  (rsp_index_i),
      .wb_busy_i    (wb_busy_i),
      .wb_err_i     (wb_err_i)
  );

endmodule
