// Slot ring of streamed weights with a full flag per bank-sized slot.
module bz_seq_ring
  import bz_pkg::*;
  import bz_desc_pkg::*;
  import bz_seq_pkg::*;
#(
    parameter int MAX_SLOTS = GLB_MAX_BANKS,
    parameter int INFLIGHT  = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              i_start,
    input logic [SLOT_W-1:0] i_slots,  // S_ring, zero without WSTREAM

    // LOADS
    // Every load of a streaming layer is tracked, so the ring knows which
    // completion fills which slots. A piece of a pass's weights takes its
    // new slots when it is issued.
    output logic              o_issue_ready,
    input  logic              i_issue,
    input  logic              i_issue_ring,
    input  logic [SLOT_W-1:0] i_alloc_slots,    // slots the piece starts to write
    input  logic [SLOT_W-1:0] i_fill_slots,     // slots full once the piece lands
    input  logic              i_pass_first,     // first piece of a pass
    input  logic [SLOT_W-1:0] i_pass_slots,
    input  logic              i_issue_counted,
    output logic              o_alloc_ready,
    output logic [SLOT_W-1:0] o_alloc_slot,
    input  logic              i_load_done,
    output logic              o_load_counted,

    // FEEDER
    input logic                    i_read_valid,
    input logic [SLOT_INDEX_W-1:0] i_read_slot,   // slot of the block the feeder reads
    input logic                    i_pass_read,   // last filter read of the oldest pass

    output logic [MAX_SLOTS-1:0] o_full,
    output logic                 o_idle
);

  localparam int FLIGHT_COUNT_W = $clog2(INFLIGHT + 1);
  localparam int PASS_COUNT_W = $clog2(MAX_SLOTS + 1);

  typedef struct packed {
    logic              ring;
    logic [SLOT_W-1:0] fill;
    logic              counted;
  } flight_t;

  logic                         streaming;
  logic    [     MAX_SLOTS-1:0] full_r;
  logic    [        SLOT_W-1:0] free_r;  // slots not taken by a pass
  logic    [        SLOT_W-1:0] alloc_ptr_r;
  logic    [        SLOT_W-1:0] full_ptr_r;
  logic    [        SLOT_W-1:0] free_ptr_r;
  logic    [        SLOT_W-1:0] freed_r;  // slots of the oldest pass already freed
  logic                         alloc;
  logic                         landed;
  logic                         release_pass;
  logic                         release_slot;
  logic    [        SLOT_W-1:0] release_count;
  logic    [     MAX_SLOTS-1:0] set_mask;
  logic    [     MAX_SLOTS-1:0] clear_mask;

  flight_t                      flight_in;
  flight_t                      flight_head;
  logic                         flight_space;
  logic                         flight_valid;
  logic    [FLIGHT_COUNT_W-1:0] flight_count;
  logic                         pass_space;
  logic                         pass_valid;
  logic    [        SLOT_W-1:0] pass_slots;
  logic    [  PASS_COUNT_W-1:0] pass_count;

  // Slots ptr to ptr + count - 1, wrapping at slots.
  function automatic logic [MAX_SLOTS-1:0] span(logic [SLOT_W-1:0] ptr, logic [SLOT_W-1:0] count,
                                                logic [SLOT_W-1:0] slots);
    logic [2*MAX_SLOTS-1:0] ones;
    logic [  MAX_SLOTS-1:0] folded;
    logic [  MAX_SLOTS-1:0] low;
    ones = ((2 * MAX_SLOTS)'(1) << count) - 1'b1;
    ones = ones << ptr;
    folded = MAX_SLOTS'(ones >> slots);
    low = (MAX_SLOTS'(1) << slots) - 1'b1;
    if (slots == SLOT_W'(MAX_SLOTS)) begin
      low = '1;
    end
    return (ones[MAX_SLOTS-1:0] & low) | folded;
  endfunction

  function automatic logic [SLOT_W-1:0] advance(logic [SLOT_W-1:0] ptr, logic [SLOT_W-1:0] count,
                                                logic [SLOT_W-1:0] slots);
    logic [SLOT_W:0] sum;
    sum = {1'b0, ptr} + {1'b0, count};
    return (sum >= {1'b0, slots}) ? SLOT_W'(sum - {1'b0, slots}) : SLOT_W'(sum);
  endfunction

  assign streaming = (i_slots != '0);

  // LOADS IN FLIGHT
  assign flight_in.ring = i_issue_ring;
  assign flight_in.fill = i_issue_ring ? i_fill_slots : '0;
  assign flight_in.counted = !i_issue_ring || i_issue_counted;

  bz_fifo #(
      .WIDTH($bits(flight_t)),
      .DEPTH(INFLIGHT)
  ) u_flight_q (
      .clk    (clk),
      .rst_n  (rst_n && !i_start),
      .i_valid(i_issue && streaming),
      .o_ready(flight_space),
      .i_data (flight_in),
      .o_valid(flight_valid),
      .i_ready(i_load_done && streaming),
      .o_data (flight_head),
      .o_count(flight_count)
  );

  // PASSES IN THE RING
  bz_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(MAX_SLOTS)
  ) u_pass_q (
      .clk    (clk),
      .rst_n  (rst_n && !i_start),
      .i_valid(alloc && i_pass_first),
      .o_ready(pass_space),
      .i_data (i_pass_slots),
      .o_valid(pass_valid),
      .i_ready(release_pass),
      .o_data (pass_slots),
      .o_count(pass_count)
  );

  assign o_issue_ready = !streaming || flight_space;
  assign o_alloc_ready = (i_alloc_slots <= free_r) && (!i_pass_first || pass_space) && flight_space;
  assign o_alloc_slot = alloc_ptr_r;

  assign alloc = i_issue && i_issue_ring && streaming;
  assign landed = i_load_done && streaming && flight_valid && flight_head.ring;
  assign o_load_counted = i_load_done && (!streaming || flight_head.counted);

  // SLOT RELEASE
  // The feeder reads a pass block by block. Every slot before the one that
  // holds its current block has seen its last read, so it is freed one per
  // cycle. The pass's last read frees the rest of it, and no slot is freed
  // in that cycle on the block rule.
  assign release_pass = i_pass_read && streaming && pass_valid;
  assign release_slot = !i_pass_read && streaming && pass_valid && i_read_valid
                     && (free_ptr_r != SLOT_W'(i_read_slot)) && (freed_r + 1'b1 < pass_slots);
  assign release_count = release_pass ? pass_slots - freed_r : SLOT_W'(release_slot);

  assign set_mask = landed ? span(full_ptr_r, flight_head.fill, i_slots) : '0;
  assign clear_mask = span(free_ptr_r, release_count, i_slots);

  // FLAGS AND POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      full_r      <= '0;
      free_r      <= i_slots;
      alloc_ptr_r <= '0;
      full_ptr_r  <= '0;
      free_ptr_r  <= '0;
      freed_r     <= '0;
    end else begin
      full_r <= (full_r | set_mask) & ~clear_mask;
      free_r <= free_r - (alloc ? i_alloc_slots : '0) + release_count;
      if (alloc) begin
        alloc_ptr_r <= advance(alloc_ptr_r, i_alloc_slots, i_slots);
      end
      if (landed) begin
        full_ptr_r <= advance(full_ptr_r, flight_head.fill, i_slots);
      end
      free_ptr_r <= advance(free_ptr_r, release_count, i_slots);
      if (release_pass) begin
        freed_r <= '0;
      end else if (release_slot) begin
        freed_r <= freed_r + 1'b1;
      end
    end
  end

  assign o_full = full_r;
  assign o_idle = !flight_valid && !pass_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_alloc_free_slots :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
      alloc |-> i_alloc_slots <= free_r && (!i_pass_first || pass_space) && flight_space);

  a_pass_has_slots :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
      alloc && i_pass_first |-> i_pass_slots != '0 && i_pass_slots < i_slots);

  a_issue_tracked :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
      i_issue && streaming |-> flight_space);

  a_done_tracked :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
      i_load_done && streaming |-> flight_valid);

  a_fill_empty_slots :
  assert property (@(posedge clk) disable iff (!rst_n || i_start) (set_mask & full_r) == '0);

  a_read_full_slots :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
      (clear_mask & ~full_r & ~set_mask) == '0);

  a_pass_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
      i_pass_read && streaming |-> pass_valid);

  a_free_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || i_start) free_r <= i_slots);

  a_freed_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
      pass_valid |-> freed_r < pass_slots);

  a_counts_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
      32'(flight_count) <= INFLIGHT && 32'(pass_count) <= MAX_SLOTS);
`endif

endmodule
