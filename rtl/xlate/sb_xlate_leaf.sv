// MTT stage of the translation unit. Every MTT response is registered with
// what its walk needs, and in the next cycle a directory entry gives the
// walk its leaf read while a leaf entry gives the final address.
module sb_xlate_leaf
  import sb_pkg::*;
  import sb_xlate_pkg::*;
(
    input logic clk_i,
    // Assertions are disabled by the raw reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // MTT response and the waiting walks
    input logic                       rsp_valid_i,
    input mtt_rsp_t                   rsp_i,
    input walk_leaf_t [WalkSlots-1:0] walk_leaf_i,

    // Slot update
    output logic                        update_valid_o,
    output logic         [SlotBits-1:0] update_slot_o,
    output walk_update_t                update_o
);

  // M1: response and walk side by side
  logic                      m1_valid_q;
  logic       [SlotBits-1:0] m1_slot_q;
  status_e                   m1_cache_status_q;
  mtt_entry_t                m1_entry_q;
  walk_leaf_t                m1_walk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
    end else begin
      m1_valid_q <= rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      m1_slot_q         <= rsp_i.tag[SlotBits-1:0];
      m1_cache_status_q <= rsp_i.status;
      m1_entry_q        <= rsp_i.data;
      m1_walk_q         <= walk_leaf_i[rsp_i.tag[SlotBits-1:0]];
    end
  end

  // The reserved bits go unread, and synthesis drops their flops
  // verilator lint_off UNUSEDSIGNAL
  logic m1_unread;
  // verilator lint_on UNUSEDSIGNAL
  assign m1_unread = ^m1_entry_q.reserved;

  // M1: status, next read or address
  xl_status_e m1_status;
  logic [63:0] m1_phys_addr;

  always_comb begin
    m1_status = XL_OK;
    if (m1_cache_status_q != ST_OK) begin
      case (m1_cache_status_q)
        ST_RANGE_ERR: m1_status = XL_NOT_PRESENT;
        ST_POISONED:  m1_status = XL_POISONED;
        default:      m1_status = XL_HOST_ERR;
      endcase
    end else if (!m1_entry_q.present) begin
      m1_status = XL_NOT_PRESENT;
    end
  end

  assign m1_phys_addr = 64'(wide_add(
      {m1_entry_q.address, FrameShift'(0)}, 64'(m1_walk_q.page_offset), 1'b0
  ));

  always_comb begin
    update_o             = '0;
    update_o.status      = m1_status;
    update_o.done        = m1_status != XL_OK || !m1_walk_q.directory;
    update_o.phys_addr   = (m1_status == XL_OK && !m1_walk_q.directory) ? m1_phys_addr : '0;
    update_o.mtt_index   = {m1_entry_q.address[IndexWidth-1:LeafLowBits], m1_walk_q.page_low};
    update_o.directory   = 1'b0;
    update_o.page_low    = m1_walk_q.page_low;
    update_o.page_offset = m1_walk_q.page_offset;
  end

  assign update_valid_o = m1_valid_q;
  assign update_slot_o  = m1_slot_q;

`ifndef SYNTHESIS
  a_tag_names_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_i |-> rsp_i.tag[TagWidth-1:SlotBits] == '0);
  a_address_only_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_o && update_o.status != XL_OK |-> update_o.done && update_o.phys_addr == '0);
  a_directory_continues :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_o && !update_o.done |-> m1_walk_q.directory && update_o.status == XL_OK);
`endif

endmodule
