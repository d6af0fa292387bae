// Descriptor fetch pointer, request port and queue of fetched descriptors.
module bz_cmd_fetch
  import bz_pkg::*;
  import bz_desc_pkg::*;
#(
    parameter int DEPTH = 2
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic        [AXI_ADDR_W-1:0] i_ring_base,
    input  ring_index_t                  i_ring_mask,
    input  logic                         i_rewind,
    input  ring_index_t                  i_rewind_slot,
    input  logic                         i_launch,
    output ring_index_t                  o_fetch_slot,
    output logic                         o_launch_ready,
    output logic                         o_desc_req_valid,
    input  logic                         i_desc_req_ready,
    output logic        [AXI_ADDR_W-1:0] o_desc_req_addr,
    input  logic                         i_desc_valid,
    input  bz_desc_t                     i_desc_data,
    input  axi_resp_e                    i_desc_resp,
    input  logic                         i_discard,
    output logic                         o_resp_seen,
    output logic                         o_resp_error,
    output axi_resp_e                    o_resp,
    output logic        [AXI_ADDR_W-1:0] o_resp_addr,
    output logic                         o_queue_valid,
    output logic                         o_queue_error,
    output bz_desc_t                     o_queue_desc,
    input  logic                         i_queue_pop,
    output logic                         o_quiet
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int QUEUE_W = DESC_W + 1;

  ring_index_t                  fetch_r;
  ring_index_t                  fetch_nxt;
  logic        [AXI_ADDR_W-1:0] fetch_addr_r;
  logic                         req_valid_r;
  logic        [AXI_ADDR_W-1:0] req_addr_r;
  logic        [   COUNT_W-1:0] outstanding_r;
  logic        [   COUNT_W-1:0] queue_count;

  logic                         req_fire;
  logic                         push;
  logic                         queue_ready;
  logic                         addr_ready;
  logic                         addr_valid;
  logic        [   COUNT_W-1:0] addr_count;
  logic                         pop;
  logic        [   QUEUE_W-1:0] queue_out;

  assign req_fire = req_valid_r && i_desc_req_ready;
  assign push = i_desc_valid && !i_discard;
  assign pop = o_queue_valid && (i_queue_pop || i_discard);

  // FETCH POINTER
  // The request address is registered from the next pointer value, so it is
  // valid in every cycle that the pointer is.
  always_comb begin
    fetch_nxt = fetch_r;
    if (i_rewind) begin
      fetch_nxt = i_rewind_slot;
    end else if (i_launch) begin
      fetch_nxt = (fetch_r + 1'b1) & i_ring_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_r      <= '0;
      fetch_addr_r <= '0;
    end else begin
      fetch_r      <= fetch_nxt;
      fetch_addr_r <= i_ring_base + AXI_ADDR_W'({fetch_nxt, 7'd0});
    end
  end

  // REQUEST
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_r   <= 1'b0;
      req_addr_r    <= '0;
      outstanding_r <= '0;
    end else begin
      if (i_launch) begin
        req_valid_r <= 1'b1;
        req_addr_r  <= fetch_addr_r;
      end else if (req_fire) begin
        req_valid_r <= 1'b0;
      end

      if (req_fire && !i_desc_valid) begin
        outstanding_r <= outstanding_r + 1'b1;
      end else if (!req_fire && i_desc_valid) begin
        outstanding_r <= outstanding_r - 1'b1;
      end
    end
  end

  // OUTSTANDING ADDRESSES
  // Every response takes the address of its request, discarded ones too, so
  // a fetch error reports its burst wherever its entry stands in the window.
  bz_fifo #(
      .WIDTH(AXI_ADDR_W),
      .DEPTH(DEPTH)
  ) u_outstanding (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_valid(req_fire),
      .o_ready(addr_ready),
      .i_data (req_addr_r),
      .o_valid(addr_valid),
      .i_ready(i_desc_valid),
      .o_data (o_resp_addr),
      .o_count(addr_count)
  );

  // Every descriptor asked for has a queue slot waiting for it.
  assign o_launch_ready = !req_valid_r && ((32'(outstanding_r) + 32'(queue_count)) < DEPTH);
  assign o_fetch_slot = fetch_r;
  assign o_desc_req_valid = req_valid_r;
  assign o_desc_req_addr = req_addr_r;

  // RESPONSE QUEUE
  bz_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_valid(push),
      .o_ready(queue_ready),
      .i_data ({i_desc_resp[1], i_desc_data}),
      .o_valid(o_queue_valid),
      .i_ready(pop),
      .o_data (queue_out),
      .o_count(queue_count)
  );

  assign o_queue_error = queue_out[DESC_W];
  assign o_queue_desc = queue_out[DESC_W-1:0];
  assign o_resp_seen = push;
  assign o_resp_error = i_desc_resp[1];
  assign o_resp = i_desc_resp;
  assign o_quiet = !req_valid_r && (outstanding_r == '0) && !o_queue_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_unrequested_response :
  assert property (@(posedge clk) disable iff (!rst_n) i_desc_valid |-> outstanding_r != '0);

  a_address_room :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> addr_ready);

  a_address_per_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      (addr_count == outstanding_r) && (addr_valid == (outstanding_r != '0)));

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> queue_ready);

  a_launch_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) i_launch |-> o_launch_ready && !i_rewind);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid_r && !i_desc_req_ready |=> req_valid_r && $stable(
      req_addr_r
  ));

  a_request_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid_r |-> req_addr_r[6:0] == '0);
`endif

endmodule
