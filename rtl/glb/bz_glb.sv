// Banked global buffer with eight requester ports and per-bank round-robin arbitration.
module bz_glb
  import bz_pkg::*;
  import bz_glb_pkg::*;
  import bz_csr_pkg::*;
#(
    parameter int GLB_BANKS = 32
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic          [GLB_PORTS-1:0] i_req_valid,
    output logic          [GLB_PORTS-1:0] o_req_ready,
    input  bz_glb_req_t   [GLB_PORTS-1:0] i_req,
    output logic          [GLB_PORTS-1:0] o_rvalid,
    output glb_word_t     [GLB_PORTS-1:0] o_rdata,
    output bz_count_inc_t                 o_count
);

  localparam int BANK_W = (GLB_BANKS > 1) ? $clog2(GLB_BANKS) : 1;
  localparam int WORDS = GLB_BANKS * GLB_BANK_WORDS;
  localparam int PORT_COUNT_W = $clog2(GLB_PORTS + 1);

  typedef logic [BANK_W-1:0] bank_idx_t;
  typedef logic [GLB_BANK_ADDR_W-1:0] bank_addr_t;

  // REQUEST DECODE
  bank_idx_t  port_bank[GLB_PORTS];
  bank_addr_t port_word[GLB_PORTS];

  always_comb begin
    for (int p = 0; p < GLB_PORTS; p++) begin
      port_bank[p] = i_req[p].addr[GLB_BANK_ADDR_W+:BANK_W];
      port_word[p] = i_req[p].addr[GLB_BANK_ADDR_W-1:0];
    end
  end

  // ARBITRATION
  logic [GLB_PORTS-1:0] bank_req  [GLB_BANKS];
  logic [GLB_PORTS-1:0] bank_grant[GLB_BANKS];
  logic [GLB_PORTS-1:0] granted;

  for (genvar b = 0; b < GLB_BANKS; b++) begin : gen_arb
    logic [GLB_PORT_IDX_W-1:0] unused_grant_idx;

    always_comb begin
      for (int p = 0; p < GLB_PORTS; p++) begin
        bank_req[b][p] = rst_n && i_req_valid[p] && (port_bank[p] == BANK_W'(b));
      end
    end

    bz_rr_arb #(
        .N(GLB_PORTS)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .i_req      (bank_req[b]),
        .i_accept   (|bank_req[b]),
        .o_grant    (bank_grant[b]),
        .o_grant_idx(unused_grant_idx)
    );
  end

  always_comb begin
    granted = '0;
    for (int b = 0; b < GLB_BANKS; b++) begin
      granted |= bank_grant[b];
    end
  end

  assign o_req_ready = granted;

  // MACRO INPUT REGISTERS
  // Packed, so synthesis keeps them as flops rather than inferring memories
  logic       [GLB_BANKS-1:0] bank_ce_r;
  logic       [GLB_BANKS-1:0] bank_we_r;
  bank_addr_t [GLB_BANKS-1:0] bank_addr_r;
  glb_word_t  [GLB_BANKS-1:0] bank_wdata_r;
  glb_word_t  [GLB_BANKS-1:0] bank_rdata;

  for (genvar b = 0; b < GLB_BANKS; b++) begin : gen_bank
    logic       sel_we;
    bank_addr_t sel_addr;
    glb_word_t  sel_wdata;

    // One-hot grant, so an AND-OR mux picks the winner
    always_comb begin
      sel_we    = 1'b0;
      sel_addr  = '0;
      sel_wdata = '0;
      for (int p = 0; p < GLB_PORTS; p++) begin
        sel_we |= bank_grant[b][p] & i_req[p].we;
        sel_addr |= {GLB_BANK_ADDR_W{bank_grant[b][p]}} & port_word[p];
        sel_wdata |= {GLB_WORD_W{bank_grant[b][p]}} & i_req[p].wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bank_ce_r[b] <= 1'b0;
      end else begin
        bank_ce_r[b] <= |bank_grant[b];
      end
    end

    always_ff @(posedge clk) begin
      if (|bank_grant[b]) begin
        bank_we_r[b]    <= sel_we;
        bank_addr_r[b]  <= sel_addr;
        bank_wdata_r[b] <= sel_wdata;
      end
    end

    bz_ram_sp_256x256 u_ram (
        .clk    (clk),
        .i_ce   (bank_ce_r[b]),
        .i_we   (bank_we_r[b]),
        .i_addr (bank_addr_r[b]),
        .i_wdata(bank_wdata_r[b]),
        .o_rdata(bank_rdata[b])
    );
  end

  // READ RETURN
  logic      [GLB_PORTS-1:0] read_s1_r;
  logic      [GLB_PORTS-1:0] read_s2_r;
  bank_idx_t [GLB_PORTS-1:0] bank_s1_r;
  bank_idx_t [GLB_PORTS-1:0] bank_s2_r;
  logic      [GLB_PORTS-1:0] rvalid_r;
  glb_word_t [GLB_PORTS-1:0] rdata_r;

  for (genvar p = 0; p < GLB_PORTS; p++) begin : gen_return
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_s1_r[p] <= 1'b0;
        read_s2_r[p] <= 1'b0;
        rvalid_r[p]  <= 1'b0;
      end else begin
        read_s1_r[p] <= granted[p] && !i_req[p].we;
        read_s2_r[p] <= read_s1_r[p];
        rvalid_r[p]  <= read_s2_r[p];
      end
    end

    always_ff @(posedge clk) begin
      bank_s1_r[p] <= port_bank[p];
      bank_s2_r[p] <= bank_s1_r[p];
      if (read_s2_r[p]) begin
        rdata_r[p] <= bank_rdata[bank_s2_r[p]];
      end
    end

    assign o_rvalid[p] = rvalid_r[p];
    assign o_rdata[p]  = rdata_r[p];
  end

  // ACCESS COUNTERS
  logic          [PORT_COUNT_W-1:0] grant_count;
  logic          [PORT_COUNT_W-1:0] stall_count;
  bz_count_inc_t                    count_r;

  always_comb begin
    grant_count = '0;
    stall_count = '0;
    for (int p = 0; p < GLB_PORTS; p++) begin
      grant_count += PORT_COUNT_W'(granted[p]);
      stall_count += PORT_COUNT_W'(rst_n && i_req_valid[p] && !granted[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_r <= '0;
    end else begin
      count_r           <= '0;
      count_r.glb       <= $bits(count_r.glb)'(grant_count) * $bits(count_r.glb)'(GLB_WORD_BYTES);
      count_r.stall_glb <= $bits(count_r.stall_glb)'(stall_count);
    end
  end

  assign o_count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [3:0] wait_r[GLB_PORTS];

  for (genvar p = 0; p < GLB_PORTS; p++) begin : gen_port_checks
    always_ff @(posedge clk) begin
      if (!rst_n || !i_req_valid[p] || o_req_ready[p]) begin
        wait_r[p] <= '0;
      end else begin
        wait_r[p] <= wait_r[p] + 1'b1;
      end
    end

    a_addr_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        i_req_valid[p] |-> 32'(i_req[p].addr) < 32'(WORDS));

    a_granted_within_eight :
    assert property (@(posedge clk) disable iff (!rst_n) wait_r[p] < 4'(GLB_PORTS));

    a_ready_needs_valid :
    assert property (@(posedge clk) disable iff (!rst_n) o_req_ready[p] |-> i_req_valid[p]);

    a_fixed_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        o_req_ready[p] && !i_req[p].we |-> ##GLB_RD_LATENCY o_rvalid[p]);
  end

  a_banks_power_of_two :
  assert property (@(posedge clk) (GLB_BANKS & (GLB_BANKS - 1)) == 0);
`endif

endmodule
