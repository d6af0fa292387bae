// Walks the chunks of a 4-D DMA command, one chunk per cycle.
module bz_dma_agen
  import bz_pkg::*;
  import bz_dma_pkg::*;
#(
    parameter int USER_W   = 1,
    parameter bit HOLD_CMD = 1'b0  // the command stays on i_cmd until its walk ends
) (
    input logic clk,
    input logic rst_n,
    input logic i_flush,
    input logic i_cmd_valid,
    output logic o_cmd_ready,
    input bz_dma_cmd_t i_cmd,
    input logic [USER_W-1:0] i_user,
    output logic o_chunk_valid,
    input logic i_chunk_ready,
    output logic [AXI_ADDR_W-1:0] o_chunk_addr,
    output logic [DMA_LEN_W-1:0] o_chunk_len,
    output logic o_chunk_row_first,
    output logic o_chunk_row_last,
    output logic o_chunk_step_last,  // last chunk of an outer step
    output logic o_chunk_cmd_first,
    output logic o_chunk_cmd_last,
    output logic o_chunk_next_contig,  // next chunk starts where this one ends
    output logic [USER_W-1:0] o_chunk_user,
    output logic o_idle
);

  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [DMA_CNT_W-1:0] count_t;

  // WALKER STATE
  logic                      walk_valid_r;
  logic                      walk_first_r;
  addr_t                     addr1_r;
  addr_t                     addr2_r;
  addr_t                     addr3_r;
  count_t                    index1_r;
  count_t                    index2_r;
  count_t                    index3_r;
  count_t                    last1;  // command fields, held or copied
  count_t                    last2;
  count_t                    last3;
  logic   [DMA_STRIDE_W-1:0] stride1;
  logic   [DMA_STRIDE_W-1:0] stride2;
  logic   [DMA_STRIDE_W-1:0] stride3;
  logic   [   DMA_LEN_W-1:0] len;
  logic                      pack1;
  logic   [      USER_W-1:0] user;

  logic                      walk_last1;
  logic                      walk_last2;
  logic                      walk_last3;
  logic                      walk_cmd_last;
  logic                      out_take;
  logic                      cmd_take;
  addr_t                     step1;
  addr_t                     step2;
  addr_t                     step3;
  addr_t                     next_addr;

  assign walk_last1    = index1_r == last1;
  assign walk_last2    = index2_r == last2;
  assign walk_last3    = index3_r == last3;
  assign walk_cmd_last = walk_last1 && walk_last2 && walk_last3;

  assign step1         = addr1_r + addr_t'(stride1);
  assign step2         = addr2_r + addr_t'(stride2);
  assign step3         = addr3_r + addr_t'(stride3);
  assign next_addr     = !walk_last1 ? step1 : (!walk_last2 ? step2 : step3);

  // Consumers carry these fields in their own user bits
  logic unused_cmd_fields;
  logic unused_ring_fields;
  assign unused_cmd_fields   = ^{i_cmd.tag, i_cmd.last, i_cmd.glb_addr, i_cmd.glb_offset};
  assign unused_ring_fields  = ^{i_cmd.ring_base, i_cmd.ring_size};

  // The chunk is the walker state itself. The next chunk's address is known
  // from the same adders, so next_contig needs no look-ahead register.
  assign o_chunk_valid       = walk_valid_r;
  assign out_take            = walk_valid_r && i_chunk_ready;

  assign o_chunk_addr        = addr1_r;
  assign o_chunk_len         = len;
  assign o_chunk_row_first   = !pack1 || (index1_r == '0);
  assign o_chunk_row_last    = !pack1 || walk_last1;
  assign o_chunk_step_last   = walk_last1;
  assign o_chunk_cmd_first   = walk_first_r;
  assign o_chunk_cmd_last    = walk_cmd_last;
  assign o_chunk_next_contig = !walk_cmd_last && (next_addr == addr1_r + addr_t'(len));
  assign o_chunk_user        = user;
  assign o_idle              = !walk_valid_r;

  // WALKER
  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      walk_valid_r <= 1'b0;
      walk_first_r <= 1'b0;
      index1_r     <= '0;
      index2_r     <= '0;
      index3_r     <= '0;
    end else if (cmd_take) begin
      walk_valid_r <= 1'b1;
      walk_first_r <= 1'b1;
      index1_r     <= '0;
      index2_r     <= '0;
      index3_r     <= '0;
    end else if (out_take) begin
      walk_first_r <= 1'b0;
      if (!walk_last1) begin
        index1_r <= index1_r + 1'b1;
      end else if (!walk_last2) begin
        index1_r <= '0;
        index2_r <= index2_r + 1'b1;
      end else if (!walk_last3) begin
        index1_r <= '0;
        index2_r <= '0;
        index3_r <= index3_r + 1'b1;
      end else begin
        walk_valid_r <= 1'b0;
      end
    end
  end

  // COMMAND FIELDS
  // A walker fed from its own command queue reads the fields in place and
  // retires the command with its last chunk. One fed from a port copies them.
  if (HOLD_CMD) begin : gen_hold
    assign o_cmd_ready = out_take && walk_cmd_last;
    assign cmd_take    = i_cmd_valid && !walk_valid_r && !i_flush;
    assign last1       = i_cmd.cnt1 - 1'b1;
    assign last2       = i_cmd.cnt2 - 1'b1;
    assign last3       = i_cmd.cnt3 - 1'b1;
    assign stride1     = i_cmd.stride1;
    assign stride2     = i_cmd.stride2;
    assign stride3     = i_cmd.stride3;
    assign len         = i_cmd.len0;
    assign pack1       = i_cmd.pack1;
    assign user        = i_user;
  end else begin : gen_copy
    count_t                    last1_r;
    count_t                    last2_r;
    count_t                    last3_r;
    logic   [DMA_STRIDE_W-1:0] stride1_r;
    logic   [DMA_STRIDE_W-1:0] stride2_r;
    logic   [DMA_STRIDE_W-1:0] stride3_r;
    logic   [   DMA_LEN_W-1:0] len_r;
    logic                      pack1_r;
    logic   [      USER_W-1:0] user_r;

    assign o_cmd_ready = rst_n && !i_flush && !walk_valid_r;
    assign cmd_take    = i_cmd_valid && o_cmd_ready;
    assign last1       = last1_r;
    assign last2       = last2_r;
    assign last3       = last3_r;
    assign stride1     = stride1_r;
    assign stride2     = stride2_r;
    assign stride3     = stride3_r;
    assign len         = len_r;
    assign pack1       = pack1_r;
    assign user        = user_r;

    always_ff @(posedge clk) begin
      if (cmd_take) begin
        last1_r   <= i_cmd.cnt1 - 1'b1;
        last2_r   <= i_cmd.cnt2 - 1'b1;
        last3_r   <= i_cmd.cnt3 - 1'b1;
        stride1_r <= i_cmd.stride1;
        stride2_r <= i_cmd.stride2;
        stride3_r <= i_cmd.stride3;
        len_r     <= i_cmd.len0;
        pack1_r   <= i_cmd.pack1;
        user_r    <= i_user;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      addr1_r <= i_cmd.addr;
      addr2_r <= i_cmd.addr;
      addr3_r <= i_cmd.addr;
    end else if (out_take && !walk_cmd_last) begin
      addr1_r <= next_addr;
      if (walk_last1) begin
        addr2_r <= next_addr;
      end
      if (walk_last1 && walk_last2) begin
        addr3_r <= next_addr;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_command_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_cmd_valid |-> i_cmd.len0 != '0 && i_cmd.cnt1 != '0 && i_cmd.cnt2 != '0 && i_cmd.cnt3 != '0);

  a_chunk_held :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      o_chunk_valid && !i_chunk_ready |=> o_chunk_valid && $stable(
      o_chunk_addr
  ));

  if (HOLD_CMD) begin : gen_hold_check
    a_command_held :
    assert property (@(posedge clk) disable iff (!rst_n || i_flush)
        walk_valid_r && !o_cmd_ready |=> i_cmd_valid && $stable(
        i_cmd
    ) && $stable(
        i_user
    ));
  end

  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid_r |-> index1_r <= last1 && index2_r <= last2 && index3_r <= last3);
`endif

endmodule
