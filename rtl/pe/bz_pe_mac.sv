// Four MAC lanes of the PE with operand, multiply and accumulate stages.
module bz_pe_mac
  import bz_pkg::*;
  import bz_noc_pkg::*;
#(
    localparam int CHANNEL_W = 2
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         i_flush,
    // issue stage
    input  logic                         i_issue,
    input  logic                         i_first,
    input  logic                         i_last,
    input  logic         [CHANNEL_W-1:0] i_channel,
    input  logic                         i_weight_upper,
    input  logic                         i_depthwise,
    input  logic                         i_w4,
    input  logic         [  ENTRY_W-1:0] i_entry,
    // weight word, one cycle after the issue
    input  filter_beat_t                 i_weight,
    // finished sums
    output logic                         o_stage_valid,
    output lane_word_t                   o_stage_data,
    output logic                         o_busy
);

  localparam int BYTE_W = 8;
  localparam int NIBBLE_W = 4;
  localparam int PRODUCT_W = 2 * BYTE_W;
  localparam int LANE_BITS = LANES * BYTE_W;

  // OPERAND STAGE
  logic operand_valid_r;
  logic operand_first_r;
  logic operand_last_r;
  logic operand_upper_r;
  logic operand_w4_r;
  logic [BYTE_W-1:0] operand_activation_r[LANES];  // activation of the low product
  logic [BYTE_W-1:0] operand_pair_r;  // odd channel in 4-bit mode
  logic [BYTE_W-1:0] activation[LANES];
  logic [BYTE_W-1:0] pair;

  // In 4-bit mode channel index h selects bytes 2h and 2h + 1 of the entry.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (i_depthwise) begin
        activation[l] = i_entry[l*BYTE_W+:BYTE_W];
      end else if (i_w4) begin
        activation[l] = i_entry[{i_channel[0], 1'b0}*BYTE_W+:BYTE_W];
      end else begin
        activation[l] = i_entry[i_channel*BYTE_W+:BYTE_W];
      end
    end
    pair = i_entry[{i_channel[0], 1'b1}*BYTE_W+:BYTE_W];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      operand_valid_r <= 1'b0;
    end else begin
      operand_valid_r <= i_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (i_issue) begin
      operand_first_r      <= i_first;
      operand_last_r       <= i_last;
      operand_upper_r      <= i_weight_upper;
      operand_w4_r         <= i_w4 && !i_depthwise;
      operand_activation_r <= activation;
      operand_pair_r       <= pair;
    end
  end

  // MULTIPLY STAGE
  // Every lane is built as two 8x4 multipliers. With INT8 weights they form
  // one 8x8 product from the unsigned low and signed high nibble, and with
  // 4-bit weights they multiply two channels by two signed nibbles.
  logic product_valid_r;
  logic product_first_r;
  logic product_last_r;
  logic signed [PRODUCT_W-1:0] product_r[LANES];
  logic signed [PRODUCT_W-1:0] product[LANES];
  logic [LANE_BITS-1:0] weight_bytes;

  assign weight_bytes = operand_upper_r ? i_weight[2*LANE_BITS-1:LANE_BITS] : i_weight[LANE_BITS-1:0];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [BYTE_W-1:0] weight;
      logic signed [BYTE_W-1:0] low_activation;
      logic signed [BYTE_W-1:0] high_activation;
      logic signed [NIBBLE_W:0] low_weight;
      logic signed [NIBBLE_W-1:0] high_weight;
      logic signed [BYTE_W+NIBBLE_W:0] low_product;
      logic signed [BYTE_W+NIBBLE_W-1:0] high_product;

      weight = weight_bytes[l*BYTE_W+:BYTE_W];
      low_activation = operand_activation_r[l];
      high_activation = operand_w4_r ? operand_pair_r : operand_activation_r[l];
      low_weight = {operand_w4_r && weight[NIBBLE_W-1], weight[NIBBLE_W-1:0]};
      high_weight = weight[BYTE_W-1:NIBBLE_W];
      low_product = low_activation * low_weight;
      high_product = high_activation * high_weight;

      if (operand_w4_r) begin
        product[l] = PRODUCT_W'(low_product) + PRODUCT_W'(high_product);
      end else begin
        product[l] = PRODUCT_W'(low_product) + (PRODUCT_W'(high_product) <<< NIBBLE_W);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      product_valid_r <= 1'b0;
    end else begin
      product_valid_r <= operand_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    if (operand_valid_r) begin
      product_first_r <= operand_first_r;
      product_last_r <= operand_last_r;
      product_r <= product;
    end
  end

  // ACCUMULATE STAGE
  // The accumulators wrap at 32 bits. The last sum of a group goes straight
  // to the psum scratchpad and the next group starts from zero.
  logic [PSUM_W-1:0] acc_r[LANES];
  logic [PSUM_W-1:0] sum  [LANES];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      sum[l] = (product_first_r ? '0 : acc_r[l]) + PSUM_W'(product_r[l]);
      o_stage_data[l*PSUM_W+:PSUM_W] = sum[l];
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid_r) begin
      acc_r <= sum;
    end
  end

  assign o_stage_valid = product_valid_r && product_last_r;
  assign o_busy = operand_valid_r || product_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_operands_known :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush) operand_valid_r |-> !$isunknown(
      {operand_first_r, operand_last_r, operand_upper_r, operand_w4_r}
  ));

  a_weight_known :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush) operand_valid_r |-> !$isunknown(
      weight_bytes
  ));

  // Group starts and ends alternate in the accumulate stage.
  logic group_open_r;

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      group_open_r <= 1'b0;
    end else if (product_valid_r) begin
      group_open_r <= !product_last_r;
    end
  end

  a_group_order :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
      product_valid_r |-> product_first_r == !group_open_r);
`endif

endmodule
