// Window of the fetched descriptors between the head and the fetch pointer.
module bz_cmd_window
  import bz_pkg::*;
  import bz_desc_pkg::*;
  import bz_cmd_pkg::*;
#(
    localparam int COUNT_W = $clog2(CMD_ENTRIES + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           i_launch,
    input  ring_index_t                    i_launch_slot,
    input  logic                           i_resp_seen,
    input  logic                           i_resp_error,
    input  logic                           i_stage_load,
    input  logic         [            7:0] i_stage_opcode,
    input  logic                           i_stage_irq,
    input  cmd_entry_t                     i_stage_entry,
    input  logic                           i_check_done,
    input  logic                           i_check_legal,
    input  logic                           i_check_fence,
    input  logic                           i_layer_fire,
    input  layer_tag_t                     i_layer_tag,
    input  logic                           i_wr_done,
    input  layer_tag_t                     i_wr_done_tag,
    input  logic                           i_dma_err,
    input  layer_tag_t                     i_dma_err_tag,
    input  logic                           i_rec_busy,
    input  logic                           i_free,
    input  logic                           i_halt,
    input  logic                           i_trim,
    output logic         [    COUNT_W-1:0] o_count,
    output cmd_entry_t                     o_old_ptr,
    output cmd_entry_t                     o_resp_ptr,
    output cmd_entry_t                     o_stage_ptr,
    output ring_index_t  [CMD_ENTRIES-1:0] o_slot,
    output logic                           o_oldest_valid,
    output entry_state_e                   o_oldest_state,
    output logic         [            7:0] o_oldest_opcode,
    output logic                           o_oldest_irq,
    output logic         [           63:0] o_oldest_age,
    output logic         [CMD_ENTRIES-1:0] o_older_all_done,
    output logic         [CMD_ENTRIES-1:0] o_older_fence_open,
    output logic                           o_done_hit,
    output logic                           o_dma_hit,
    output cmd_entry_t                     o_dma_entry
);

  // STATE
  logic         [CMD_ENTRIES-1:0]       ent_valid_r;
  entry_state_e [CMD_ENTRIES-1:0]       ent_state_r;
  ring_index_t  [CMD_ENTRIES-1:0]       ent_slot_r;
  logic         [CMD_ENTRIES-1:0][ 7:0] ent_opcode_r;
  logic         [CMD_ENTRIES-1:0]       ent_irq_r;
  layer_tag_t   [CMD_ENTRIES-1:0]       ent_tag_r;
  logic         [CMD_ENTRIES-1:0][63:0] ent_age;
  cmd_entry_t                           old_ptr_r;
  cmd_entry_t                           alloc_ptr_r;
  cmd_entry_t                           resp_ptr_r;
  cmd_entry_t                           stage_ptr_r;
  logic         [    COUNT_W-1:0]       count_r;

  // ENTRY ORDER
  // Entries are allocated in ring order, so age is the distance from the
  // oldest one.
  function automatic cmd_entry_t distance(input cmd_entry_t entry, input cmd_entry_t oldest);
    return entry - oldest;
  endfunction

  always_comb begin
    for (int x = 0; x < CMD_ENTRIES; x++) begin
      o_older_all_done[x]   = 1'b1;
      o_older_fence_open[x] = 1'b0;
      for (int e = 0; e < CMD_ENTRIES; e++) begin
        if (ent_valid_r[e] && (distance(
                cmd_entry_t'(e), old_ptr_r
            ) < distance(
                cmd_entry_t'(x), old_ptr_r
            ))) begin
          if (ent_state_r[e] != ENT_DONE) begin
            o_older_all_done[x] = 1'b0;
          end
          if (ent_state_r[e] == ENT_FENCE) begin
            o_older_fence_open[x] = 1'b1;
          end
        end
      end
    end
  end

  // TAG LOOKUP
  cmd_entry_t done_entry;

  always_comb begin
    o_done_hit  = 1'b0;
    done_entry  = '0;
    o_dma_hit   = 1'b0;
    o_dma_entry = '0;
    for (int e = 0; e < CMD_ENTRIES; e++) begin
      if (ent_valid_r[e] && (ent_state_r[e] == ENT_RUN) && (ent_tag_r[e] == i_wr_done_tag)) begin
        o_done_hit = i_wr_done;
        done_entry = cmd_entry_t'(e);
      end
      // The record in flight has already left the window of errors.
      if (ent_valid_r[e] && (ent_state_r[e] inside {ENT_RUN, ENT_DONE})
          && (ent_tag_r[e] == i_dma_err_tag)
          && !(i_rec_busy && (cmd_entry_t'(e) == old_ptr_r))) begin
        o_dma_hit   = i_dma_err;
        o_dma_entry = cmd_entry_t'(e);
      end
    end
  end

  // ENTRIES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ent_valid_r  <= '0;
      ent_state_r  <= '{default: ENT_FETCH};
      ent_slot_r   <= '0;
      ent_opcode_r <= '0;
      ent_irq_r    <= '0;
      ent_tag_r    <= '0;
      old_ptr_r    <= '0;
      alloc_ptr_r  <= '0;
      resp_ptr_r   <= '0;
      stage_ptr_r  <= '0;
      count_r      <= '0;
    end else begin
      // fetch request and response
      if (i_launch) begin
        ent_valid_r[alloc_ptr_r] <= 1'b1;
        ent_state_r[alloc_ptr_r] <= ENT_FETCH;
        ent_slot_r[alloc_ptr_r]  <= i_launch_slot;
        alloc_ptr_r              <= alloc_ptr_r + 1'b1;
      end

      if (i_resp_seen) begin
        ent_state_r[resp_ptr_r] <= i_resp_error ? ENT_FETCH_ERR : ENT_QUEUED;
        resp_ptr_r              <= resp_ptr_r + 1'b1;
      end

      if (i_stage_load) begin
        ent_opcode_r[stage_ptr_r] <= i_stage_opcode;
        ent_irq_r[stage_ptr_r]    <= i_stage_irq;
        stage_ptr_r               <= stage_ptr_r + 1'b1;
      end

      // check result
      if (i_check_done) begin
        if (!i_check_legal) begin
          ent_state_r[i_stage_entry] <= ENT_ILLEGAL;
        end else if (i_check_fence) begin
          ent_state_r[i_stage_entry] <= ENT_FENCE;
        end
      end

      // layer progress
      if (i_layer_fire) begin
        ent_state_r[i_stage_entry] <= ENT_RUN;
        ent_tag_r[i_stage_entry]   <= i_layer_tag;
      end

      for (int e = 0; e < CMD_ENTRIES; e++) begin
        if (ent_valid_r[e] && (ent_state_r[e] == ENT_FENCE) && o_older_all_done[e]) begin
          ent_state_r[e] <= ENT_DONE;
        end
      end

      if (o_done_hit) begin
        ent_state_r[done_entry] <= ENT_DONE;
      end

      if (o_dma_hit) begin
        ent_state_r[o_dma_entry] <= ENT_DMA_ERR;
      end

      // completion and recovery
      if (i_free) begin
        ent_valid_r[old_ptr_r] <= 1'b0;
        old_ptr_r              <= old_ptr_r + 1'b1;
      end

      count_r <= count_r + COUNT_W'(i_launch) - COUNT_W'(i_free);

      if (i_halt) begin
        ent_valid_r <= '0;
        count_r     <= '0;
        old_ptr_r   <= alloc_ptr_r;
        resp_ptr_r  <= alloc_ptr_r;
        stage_ptr_r <= alloc_ptr_r;
      end else if (i_trim) begin
        for (int e = 0; e < CMD_ENTRIES; e++) begin
          if (cmd_entry_t'(e) != old_ptr_r) begin
            ent_valid_r[e] <= 1'b0;
          end
        end
        count_r     <= COUNT_W'(1);
        alloc_ptr_r <= old_ptr_r + 1'b1;
        resp_ptr_r  <= old_ptr_r + 1'b1;
        stage_ptr_r <= old_ptr_r + 1'b1;
      end
    end
  end

  // CYCLE COUNTERS
  for (genvar e = 0; e < CMD_ENTRIES; e++) begin : gen_age
    logic restart;

    assign restart = i_launch && (alloc_ptr_r == cmd_entry_t'(e));

    bz_cmd_age u_age (
        .clk      (clk),
        .rst_n    (rst_n),
        .i_restart(restart),
        .o_value  (ent_age[e])
    );
  end

  // OUTPUTS
  assign o_count         = count_r;
  assign o_old_ptr       = old_ptr_r;
  assign o_resp_ptr      = resp_ptr_r;
  assign o_stage_ptr     = stage_ptr_r;
  assign o_slot          = ent_slot_r;
  assign o_oldest_valid  = ent_valid_r[old_ptr_r];
  assign o_oldest_state  = ent_state_r[old_ptr_r];
  assign o_oldest_opcode = ent_opcode_r[old_ptr_r];
  assign o_oldest_irq    = ent_irq_r[old_ptr_r];
  assign o_oldest_age    = ent_age[old_ptr_r];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_r <= COUNT_W'(CMD_ENTRIES));

  a_count_matches_valid :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_r) == $countones(ent_valid_r));

  a_stage_entry_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_stage_load |-> ent_valid_r[stage_ptr_r] && (ent_state_r[stage_ptr_r] == ENT_QUEUED));
`endif

endmodule
