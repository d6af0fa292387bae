// Parameter loader and double-buffered parameter store of the PPU.
module bz_ppu_param
  import bz_pkg::*;
  import bz_glb_pkg::*;
#(
    parameter int ARRAY_COLS = MAX_COLS,
    parameter int MULT_W = 16,
    parameter int SHIFT_W = 6,
    localparam int Q_W = $clog2(MAX_P4),
    localparam int COL_W = (ARRAY_COLS > 1) ? $clog2(ARRAY_COLS) : 1
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      i_flush,
    input  logic                                                      i_load_valid,
    input  logic                                                      i_load_slot,
    input  logic        [ COL_CNT_W-1:0]                              i_load_cols,
    input  logic        [      P4_W-1:0]                              i_load_p4,
    input  logic        [ARRAY_COLS-1:0][GLB_ADDR_W-1:0]              i_load_addr,
    input  logic        [ARRAY_COLS-1:0][      P4_W-1:0]              i_load_groups,
    output logic                                                      o_load_done,
    output logic                                                      o_glb_valid,
    input  logic                                                      i_glb_ready,
    output bz_glb_req_t                                               o_glb_req,
    input  logic                                                      i_glb_rvalid,
    input  glb_word_t                                                 i_glb_rdata,
    input  logic                                                      i_rd_slot,
    input  logic        [     COL_W-1:0]                              i_rd_col,
    input  logic        [           1:0][       Q_W-1:0]              i_rd_group,
    output logic        [           1:0][     LANES-1:0][ PSUM_W-1:0] o_bias,
    output logic        [           1:0][     LANES-1:0][ MULT_W-1:0] o_mult,
    output logic        [           1:0][     LANES-1:0][SHIFT_W-1:0] o_shift,
    output logic                                                      o_idle
);

  localparam int RECORD_W = 64;
  localparam int MULT_LSB = 32;
  localparam int SHIFT_LSB = 48;

  typedef struct packed {
    logic [LANES-1:0][PSUM_W-1:0]  bias;
    logic [LANES-1:0][MULT_W-1:0]  mult;
    logic [LANES-1:0][SHIFT_W-1:0] shift;
  } param_t;

  typedef enum logic [1:0] {
    PARAM_IDLE,
    PARAM_ISSUE,
    PARAM_WAIT
  } param_state_e;

  typedef struct packed {
    logic             slot;
    logic [COL_W-1:0] col;
    logic [Q_W-1:0]   group;
  } tag_t;

  logic clear_n;

  assign clear_n = rst_n && !i_flush;

  // READ SEQUENCE
  param_state_e             state_r;
  param_state_e             state_nxt;
  logic         [COL_W-1:0] col_r;
  logic         [COL_W-1:0] col_nxt;
  logic         [  Q_W-1:0] group_r;
  logic         [  Q_W-1:0] group_nxt;
  glb_addr_t                addr_r;
  glb_addr_t                addr_nxt;
  logic                     fetch_r;  // entry is read, its group is below M4
  logic                     fetch_nxt;
  logic                     issue;
  logic                     advance;
  logic                     last_group;
  logic                     last_col;
  logic                     returns_pending;

  assign issue = o_glb_valid && i_glb_ready;
  assign advance = issue || (state_r == PARAM_ISSUE && !fetch_r);
  assign last_group = group_r == Q_W'(i_load_p4 - 1'b1);
  assign last_col = COL_CNT_W'(col_r) == i_load_cols - 1'b1;

  always_comb begin
    state_nxt   = state_r;
    col_nxt     = col_r;
    group_nxt   = group_r;
    addr_nxt    = addr_r;
    o_load_done = 1'b0;

    unique case (state_r)
      PARAM_IDLE: begin
        if (i_load_valid) begin
          state_nxt = PARAM_ISSUE;
          col_nxt   = '0;
          group_nxt = '0;
          addr_nxt  = i_load_addr[0];
        end
      end

      PARAM_ISSUE: begin
        if (advance) begin
          if (!last_group) begin
            group_nxt = group_r + 1'b1;
            addr_nxt  = addr_r + 1'b1;
          end else if (!last_col) begin
            group_nxt = '0;
            col_nxt   = col_r + 1'b1;
            addr_nxt  = i_load_addr[col_r+1'b1];
          end else begin
            state_nxt = PARAM_WAIT;
          end
        end
      end

      default: begin
        if (!returns_pending) begin
          state_nxt   = PARAM_IDLE;
          o_load_done = 1'b1;
        end
      end
    endcase

    fetch_nxt = P4_W'(group_nxt) < i_load_groups[col_nxt];
  end

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      state_r <= PARAM_IDLE;
      col_r   <= '0;
      group_r <= '0;
      addr_r  <= '0;
      fetch_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      col_r   <= col_nxt;
      group_r <= group_nxt;
      addr_r  <= addr_nxt;
      fetch_r <= fetch_nxt;
    end
  end

  // Entries past M4 are stepped over at one per cycle without a read.
  assign o_glb_valid     = state_r == PARAM_ISSUE && fetch_r;
  assign o_glb_req.we    = 1'b0;
  assign o_glb_req.addr  = addr_r;
  assign o_glb_req.wdata = '0;

  // RETURN TAGS
  logic [GLB_RD_LATENCY-1:0] tag_valid_r;
  tag_t                      tag_r       [GLB_RD_LATENCY];

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      tag_valid_r <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[GLB_RD_LATENCY-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    tag_r[0] <= '{slot: i_load_slot, col: col_r, group: group_r};
    for (int s = 1; s < GLB_RD_LATENCY; s++) begin
      tag_r[s] <= tag_r[s-1];
    end
  end

  assign returns_pending = |tag_valid_r;

  // STORE
  // Entry (slot, column, group) holds the four channel records of one GLB
  // word. A slot is refilled only after its command has written its last
  // word, so loads never meet reads of the same slot.
  param_t store_r  [2][ARRAY_COLS][MAX_P4];
  param_t incoming;
  tag_t   arriving;

  assign arriving = tag_r[GLB_RD_LATENCY-1];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      incoming.bias[l]  = i_glb_rdata[l*RECORD_W+:PSUM_W];
      incoming.mult[l]  = i_glb_rdata[l*RECORD_W+MULT_LSB+:MULT_W];
      incoming.shift[l] = i_glb_rdata[l*RECORD_W+SHIFT_LSB+:SHIFT_W];
    end
  end

  always_ff @(posedge clk) begin
    if (tag_valid_r[GLB_RD_LATENCY-1]) begin
      store_r[arriving.slot][arriving.col][arriving.group] <= incoming;
    end
  end

  // READ PORTS
  param_t selected[2];

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      selected[c] = store_r[i_rd_slot][i_rd_col][i_rd_group[c]];
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      o_bias[c]  <= selected[c].bias;
      o_mult[c]  <= selected[c].mult;
      o_shift[c] <= selected[c].shift;
    end
  end

  assign o_idle = state_r == PARAM_IDLE && !returns_pending;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_return_expected :
  assert property (@(posedge clk) disable iff (!clear_n)
      tag_valid_r[GLB_RD_LATENCY-1] |-> i_glb_rvalid);

  a_load_shape :
  assert property (@(posedge clk) disable iff (!clear_n)
      i_load_valid |-> i_load_cols != '0 && i_load_cols <= COL_CNT_W'(ARRAY_COLS) &&
      i_load_p4 != '0 && i_load_p4 <= P4_W'(MAX_P4));

  a_request_held :
  assert property (@(posedge clk) disable iff (!clear_n)
      o_glb_valid && !i_glb_ready |=> o_glb_valid && $stable(
      o_glb_req
  ));

  a_read_only :
  assert property (@(posedge clk) disable iff (!clear_n) o_glb_valid |-> !o_glb_req.we);
`endif

endmodule
