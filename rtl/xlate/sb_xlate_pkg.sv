// Types shared by the units of the translation unit
package sb_xlate_pkg;

  import sb_pkg::*;

  // Walk slots
  localparam int unsigned WalkSlots = 16;
  localparam int unsigned SlotBits = $clog2(WalkSlots);
  localparam int unsigned ClientBits = $clog2(NumClients);

  // A page shift is at most 31, so a page offset fits in 31 bits
  localparam int unsigned PageShiftWidth = 5;
  localparam int unsigned PageOffsetWidth = (1 << PageShiftWidth) - 1;

  // MTT entries name 4 KB frames
  localparam int unsigned FrameShift = 12;

  // Leaf index bits taken from the page number in a two-level walk
  localparam int unsigned LeafLowBits = 3;

  typedef enum logic [2:0] {
    WALK_FREE     = 3'd0,
    WALK_MPT_REQ  = 3'd1,
    WALK_MPT_WAIT = 3'd2,
    WALK_MTT_REQ  = 3'd3,
    WALK_MTT_WAIT = 3'd4,
    WALK_DONE     = 3'd5,
    WALK_OUT      = 3'd6
  } walk_phase_e;

  // Result of a pipeline pass, written into the walk's slot. A finished walk
  // carries its status and address, and an unfinished one the next MTT read.
  typedef struct packed {
    logic                       done;
    xl_status_e                 status;
    logic [63:0]                phys_addr;
    logic [IndexWidth-1:0]      mtt_index;
    logic                       directory;
    logic [LeafLowBits-1:0]     page_low;
    logic [PageOffsetWidth-1:0] page_offset;
  } walk_update_t;

  // Cache read of a walk, which carries the function of its translation
  typedef struct packed {
    logic [FuncWidth-1:0]  func;
    logic [IndexWidth-1:0] index;
  } walk_read_t;

  // What the MTT stage needs of a waiting walk
  typedef struct packed {
    logic                       directory;
    logic [LeafLowBits-1:0]     page_low;
    logic [PageOffsetWidth-1:0] page_offset;
  } walk_leaf_t;

  // 64-bit add with carry in and out, as two 32-bit halves with the upper
  // half computed for both carries. Synthesis otherwise builds a chain that
  // misses the clock after the slot and tag multiplexers.
  function automatic logic [64:0] wide_add(input logic [63:0] a, input logic [63:0] b,
                                           input logic carry);
    logic [32:0] low;
    logic [32:0] high;
    logic [32:0] high_carry;
    low        = {1'b0, a[31:0]} + {1'b0, b[31:0]} + 33'(carry);
    high       = {1'b0, a[63:32]} + {1'b0, b[63:32]};
    high_carry = {1'b0, a[63:32]} + {1'b0, b[63:32]} + 33'd1;
    return low[32] ? {high_carry, low[31:0]} : {high, low[31:0]};
  endfunction

endpackage
