// Check pipeline of the translation unit. Every MPT response enters it in
// the cycle it arrives, together with the request of the walk named by its
// tag, and four cycles later the walk's slot gets either its final status and
// address or the index of its first MTT read. The wide arithmetic is spread
// so that no stage holds more than one 64-bit add or compare in series.
module sb_xlate_check
  import sb_pkg::*;
  import sb_xlate_pkg::*;
(
    input logic clk_i,
    // Assertions are disabled by the raw reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // MPT response and the walks' requests
    input logic                     rsp_valid_i,
    input mpt_rsp_t                 rsp_i,
    input xl_req_t  [WalkSlots-1:0] walk_req_i,

    // Slot update
    output logic                        update_valid_o,
    output logic         [SlotBits-1:0] update_slot_o,
    output walk_update_t                update_o
);

  localparam int unsigned WideBits = 65;

  // S1: response and request side by side
  logic                      s1_valid_q;
  logic       [SlotBits-1:0] s1_slot_q;
  status_e                   s1_cache_status_q;
  mpt_entry_t                s1_entry_q;
  xl_req_t                   s1_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      s1_slot_q         <= rsp_i.tag[SlotBits-1:0];
      s1_cache_status_q <= rsp_i.status;
      s1_entry_q        <= rsp_i.data;
      s1_req_q          <= walk_req_i[rsp_i.tag[SlotBits-1:0]];
    end
  end

  // The reserved bits, the function and the tag go unread, and synthesis
  // drops their flops
  // verilator lint_off UNUSEDSIGNAL
  logic s1_unread;
  // verilator lint_on UNUSEDSIGNAL
  assign s1_unread = ^{s1_entry_q.reserved, s1_req_q.func, s1_req_q.tag};

  // S1: field checks and cache status
  xl_status_e s1_status;

  always_comb begin
    s1_status = XL_OK;
    if (s1_cache_status_q != ST_OK) begin
      case (s1_cache_status_q)
        ST_RANGE_ERR: s1_status = XL_INVALID_KEY;
        ST_POISONED:  s1_status = XL_POISONED;
        default:      s1_status = XL_HOST_ERR;
      endcase
    end else if (!s1_entry_q.valid || s1_entry_q.key != s1_req_q.key || s1_entry_q.levels == 2'd3) begin
      s1_status = XL_INVALID_KEY;
    end else if (s1_entry_q.pd != s1_req_q.pd) begin
      s1_status = XL_PD_MISMATCH;
    end else if ((s1_req_q.access & ~s1_entry_q.access) != '0) begin
      s1_status = XL_ACCESS_DENIED;
    end
  end

  // S1: offset and both ends of the range
  logic [       WideBits-1:0] s1_offset;
  logic [       WideBits-1:0] s1_request_end;
  logic [       WideBits-1:0] s1_region_end;
  logic [               31:0] s1_last_delta;
  logic [PageOffsetWidth-1:0] s1_offset_mask;

  // The difference carries out exactly when there is no borrow
  logic [       WideBits-1:0] s1_difference;

  assign s1_difference  = wide_add(s1_req_q.virt_addr, ~s1_entry_q.virt_base, 1'b1);
  assign s1_offset      = {!s1_difference[64], s1_difference[63:0]};
  assign s1_request_end = wide_add(s1_req_q.virt_addr, 64'(s1_req_q.length), 1'b0);
  assign s1_region_end  = wide_add(s1_entry_q.virt_base, s1_entry_q.length, 1'b0);
  assign s1_last_delta  = s1_req_q.length - 1'b1;
  assign s1_offset_mask = ~({PageOffsetWidth{1'b1}} << s1_entry_q.page_shift);

  // S2
  logic                             s2_valid_q;
  logic       [       SlotBits-1:0] s2_slot_q;
  xl_status_e                       s2_status_q;
  logic       [       WideBits-1:0] s2_offset_q;
  logic       [       WideBits-1:0] s2_request_end_q;
  logic       [       WideBits-1:0] s2_region_end_q;
  logic       [               31:0] s2_last_delta_q;
  logic       [PageOffsetWidth-1:0] s2_offset_mask_q;
  logic       [ PageShiftWidth-1:0] s2_page_shift_q;
  logic       [                1:0] s2_levels_q;
  logic       [     IndexWidth-1:0] s2_mtt_index_q;
  logic       [               63:0] s2_phys_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_slot_q        <= s1_slot_q;
    s2_status_q      <= s1_status;
    s2_offset_q      <= s1_offset;
    s2_request_end_q <= s1_request_end;
    s2_region_end_q  <= s1_region_end;
    s2_last_delta_q  <= s1_last_delta;
    s2_offset_mask_q <= s1_offset_mask;
    s2_page_shift_q  <= s1_entry_q.page_shift;
    s2_levels_q      <= s1_entry_q.levels;
    s2_mtt_index_q   <= s1_entry_q.mtt_index;
    s2_phys_base_q   <= s1_entry_q.phys_base;
  end

  // S2: range ends, last byte, flat address and page number
  // The offset's top bit is the borrow of virt_addr - virt_base.
  xl_status_e                       s2_status;
  logic       [       WideBits-1:0] s2_offset_last;
  logic       [               63:0] s2_phys_flat;
  logic       [               63:0] s2_page;
  logic       [PageOffsetWidth-1:0] s2_page_offset;

  always_comb begin
    s2_status = s2_status_q;
    if (s2_status_q == XL_OK && (s2_offset_q[WideBits-1] || s2_request_end_q > s2_region_end_q)) begin
      s2_status = XL_OUT_OF_BOUNDS;
    end
  end

  assign s2_offset_last = wide_add(s2_offset_q[63:0], 64'(s2_last_delta_q), 1'b0);
  assign s2_phys_flat   = 64'(wide_add(s2_phys_base_q, s2_offset_q[63:0], 1'b0));
  assign s2_page        = s2_offset_q[63:0] >> s2_page_shift_q;
  assign s2_page_offset = s2_offset_q[PageOffsetWidth-1:0] & s2_offset_mask_q;

  // S3
  localparam int unsigned DirectoryBits = IndexWidth + LeafLowBits;

  logic                             s3_valid_q;
  logic       [       SlotBits-1:0] s3_slot_q;
  xl_status_e                       s3_status_q;
  logic       [               63:0] s3_offset_q;
  logic       [       WideBits-1:0] s3_offset_last_q;
  logic       [PageOffsetWidth-1:0] s3_offset_mask_q;
  logic       [                1:0] s3_levels_q;
  logic       [     IndexWidth-1:0] s3_mtt_index_q;
  logic       [               63:0] s3_phys_flat_q;
  logic       [  DirectoryBits-1:0] s3_page_q;
  logic                             s3_page_high_leaf_q;
  logic                             s3_page_high_directory_q;
  logic       [PageOffsetWidth-1:0] s3_page_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_slot_q                <= s2_slot_q;
    s3_status_q              <= s2_status;
    s3_offset_q              <= s2_offset_q[63:0];
    s3_offset_last_q         <= s2_offset_last;
    s3_offset_mask_q         <= s2_offset_mask_q;
    s3_levels_q              <= s2_levels_q;
    s3_mtt_index_q           <= s2_mtt_index_q;
    s3_phys_flat_q           <= s2_phys_flat;
    s3_page_q                <= s2_page[DirectoryBits-1:0];
    s3_page_high_leaf_q      <= |s2_page[63:IndexWidth];
    s3_page_high_directory_q <= |s2_page[63:DirectoryBits];
    s3_page_offset_q         <= s2_page_offset;
  end

  // S3: page crossing and the first MTT index
  // The first and last byte sit on one page when their offsets agree in
  // every bit at or above the page shift.
  logic                        s3_cross;
  logic       [  IndexWidth:0] s3_leaf_sum;
  logic       [  IndexWidth:0] s3_directory_sum;
  logic                        s3_index_fits;
  xl_status_e                  s3_status;
  logic       [IndexWidth-1:0] s3_first_index;

  assign s3_cross = |(({1'b0, s3_offset_q} ^ s3_offset_last_q)
                      & ~{{(WideBits - PageOffsetWidth) {1'b0}}, s3_offset_mask_q});
  assign s3_leaf_sum = {1'b0, s3_mtt_index_q} + {1'b0, s3_page_q[IndexWidth-1:0]};
  assign s3_directory_sum = {1'b0, s3_mtt_index_q} + {1'b0, s3_page_q[DirectoryBits-1:LeafLowBits]};

  always_comb begin
    if (s3_levels_q == 2'd1) begin
      s3_index_fits  = !s3_page_high_leaf_q && !s3_leaf_sum[IndexWidth];
      s3_first_index = s3_leaf_sum[IndexWidth-1:0];
    end else begin
      s3_index_fits  = !s3_page_high_directory_q && !s3_directory_sum[IndexWidth];
      s3_first_index = s3_directory_sum[IndexWidth-1:0];
    end
  end

  always_comb begin
    s3_status = s3_status_q;
    if (s3_status_q == XL_OK) begin
      if (s3_cross) s3_status = XL_OUT_OF_BOUNDS;
      else if (s3_levels_q != 2'd0 && !s3_index_fits) s3_status = XL_NOT_PRESENT;
    end
  end

  // Slot update
  always_comb begin
    update_o             = '0;
    update_o.status      = s3_status;
    update_o.done        = s3_status != XL_OK || s3_levels_q == 2'd0;
    update_o.phys_addr   = (s3_status == XL_OK) ? s3_phys_flat_q : '0;
    update_o.mtt_index   = s3_first_index;
    update_o.directory   = s3_levels_q == 2'd2;
    update_o.page_low    = s3_page_q[LeafLowBits-1:0];
    update_o.page_offset = s3_page_offset_q;
  end

  assign update_valid_o = s3_valid_q;
  assign update_slot_o  = s3_slot_q;

`ifndef SYNTHESIS
  a_length_stored_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q |-> s1_req_q.length != '0);
  a_tag_names_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_i |-> rsp_i.tag[TagWidth-1:SlotBits] == '0);
  a_status_defined :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_o |-> update_o.status <= XL_POISONED);
  a_address_only_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_o && update_o.status != XL_OK |-> update_o.done && update_o.phys_addr == '0);
  a_walk_needs_levels :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_o && !update_o.done |-> s3_levels_q inside {2'd1, 2'd2});
`endif

endmodule
