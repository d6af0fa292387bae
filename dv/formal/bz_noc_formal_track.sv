// Follows two marked data words of one bus to one PE and checks their deliveries.
module bz_noc_formal_track #(
    parameter int UNITS  = 2,    // halves or beats of a word
    parameter int UNIT_W = 128,
    parameter bit CHECK  = 1'b1  // the proof of the other bus leaves this one out
) (
    input logic clk,
    input logic clear_n,

    input  logic                    i_take,         // data word accepted from the feeder
    input  logic                    i_match,        // its IDs match the PE
    input  logic                    i_pick_first,
    input  logic                    i_pick_second,
    input  logic [UNITS*UNIT_W-1:0] i_data,
    output logic                    o_marks_ok,     // marks of the word taken

    input logic              i_deliver,  // a unit handed to the PE
    input logic [UNIT_W-1:0] i_unit,
    input logic              i_queued    // a word is still held by the stages
);

  localparam int INDEX_W = (UNITS > 1) ? $clog2(UNITS) : 1;

  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_WAIT,
    TRACK_DONE
  } track_e;

  // MARKS
  // Bit 0 of every unit marks the first word, bit 1 the second, and the bits
  // above hold the unit index. Every other word carries neither mark.
  track_e first_r;
  track_e second_r;
  logic   first_pick;
  logic   second_pick;

  assign first_pick = i_take && i_pick_first && first_r == TRACK_IDLE;
  assign second_pick = i_take && i_pick_second && !first_pick && first_r != TRACK_IDLE
      && second_r == TRACK_IDLE;

  always_comb begin
    o_marks_ok = 1'b1;
    for (int unit = 0; unit < UNITS; unit++) begin
      o_marks_ok &= i_data[unit*UNIT_W] == first_pick;
      o_marks_ok &= i_data[unit*UNIT_W+1] == second_pick;
      if (first_pick || second_pick) begin
        o_marks_ok &= i_data[unit*UNIT_W+2+:INDEX_W] == INDEX_W'(unit);
      end
    end
  end

  // TRACKERS
  logic               first_expect_r;
  logic               second_expect_r;
  logic [INDEX_W-1:0] first_count_r;
  logic [INDEX_W-1:0] second_count_r;
  logic               first_unit;
  logic               second_unit;
  logic [INDEX_W-1:0] unit_index;

  assign first_unit  = i_deliver && i_unit[0];
  assign second_unit = i_deliver && i_unit[1];
  assign unit_index  = i_unit[2+:INDEX_W];

  logic unused_unit_bits;

  assign unused_unit_bits = ^i_unit;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      first_r         <= TRACK_IDLE;
      second_r        <= TRACK_IDLE;
      first_expect_r  <= 1'b0;
      second_expect_r <= 1'b0;
      first_count_r   <= '0;
      second_count_r  <= '0;
    end else begin
      if (first_pick) begin
        first_r        <= TRACK_WAIT;
        first_expect_r <= i_match;
        first_count_r  <= '0;
      end else if (first_unit) begin
        first_count_r <= first_count_r + 1'b1;
        if (first_count_r == INDEX_W'(UNITS - 1)) begin
          first_r <= TRACK_DONE;
        end
      end
      if (second_pick) begin
        second_r        <= TRACK_WAIT;
        second_expect_r <= i_match;
        second_count_r  <= '0;
      end else if (second_unit) begin
        second_count_r <= second_count_r + 1'b1;
        if (second_count_r == INDEX_W'(UNITS - 1)) begin
          second_r <= TRACK_DONE;
        end
      end
    end
  end

  // FORMAL PROPERTIES
  logic first_owed;
  logic second_owed;

  assign first_owed  = first_r == TRACK_WAIT && first_expect_r;
  assign second_owed = second_r == TRACK_WAIT && second_expect_r;

  always_comb begin
    if (CHECK && clear_n) begin
      // Only to a matching PE, once, units in order
      assert (!first_unit || (first_owed && unit_index == first_count_r));
      assert (!second_unit || (second_owed && unit_index == second_count_r));

      // The later word waits until the earlier one is whole
      assert (!second_unit || !first_owed);

      // Nothing owed once the stages are empty
      assert (i_queued || (!first_owed && !second_owed));
    end
  end

  // SIMULATION PROPERTIES
`ifdef VERILATOR
  a_first_once_in_order :
  assert property (@(posedge clk) disable iff (!clear_n)
      first_unit |-> first_owed && unit_index == first_count_r);

  a_second_once_in_order :
  assert property (@(posedge clk) disable iff (!clear_n)
      second_unit |-> second_owed && unit_index == second_count_r);

  a_second_after_first :
  assert property (@(posedge clk) disable iff (!clear_n)
      second_pick && i_match && first_owed |=> !second_unit until (first_r == TRACK_DONE));

  a_nothing_lost :
  assert property (@(posedge clk) disable iff (!clear_n) !i_queued |-> !first_owed && !second_owed);
`endif

endmodule
