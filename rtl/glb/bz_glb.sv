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
    input  logic                          i_flush,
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
  localparam int SLOTS = GLB_SKID_SLOTS;
  localparam int ENTRIES = GLB_PORTS * SLOTS;

  typedef logic [BANK_W-1:0] bank_idx_t;
  typedef logic [GLB_BANK_ADDR_W-1:0] bank_addr_t;

  // Two entries of one port are ordered by the port itself. Two entries of
  // different ports need an order only if one of them writes.
  function automatic logic ordered_pair(int port_a, int port_b);
    return port_a != port_b && (GLB_WRITE_PORTS[port_a] || GLB_WRITE_PORTS[port_b]);
  endfunction

  // REQUEST SKIDS
  // Every port owns two entries, so o_req_ready is a registered flag and a
  // port still issues one request per cycle while its head is granted.
  logic      [  ENTRIES-1:0] entry_valid_r;
  logic      [  ENTRIES-1:0] entry_we_r;
  glb_addr_t [  ENTRIES-1:0] entry_addr_r;
  glb_word_t [  ENTRIES-1:0] entry_wdata;
  logic      [GLB_PORTS-1:0] head_r;  // slot of the older entry
  logic      [GLB_PORTS-1:0] tail_r;  // slot the next request fills
  logic      [GLB_PORTS-1:0] ready_r;

  logic      [GLB_PORTS-1:0] push;
  logic      [GLB_PORTS-1:0] granted;
  logic      [  ENTRIES-1:0] entry_push;
  logic      [  ENTRIES-1:0] entry_leave;
  logic      [  ENTRIES-1:0] entry_valid_nxt;

  assign o_req_ready = rst_n ? ready_r : '0;
  assign push = i_req_valid & o_req_ready;

  always_comb begin
    for (int p = 0; p < GLB_PORTS; p++) begin
      for (int s = 0; s < SLOTS; s++) begin
        entry_push[p*SLOTS+s]  = push[p] && (tail_r[p] == 1'(s));
        entry_leave[p*SLOTS+s] = granted[p] && (head_r[p] == 1'(s));
      end
    end
    entry_valid_nxt = (entry_valid_r & ~entry_leave) | entry_push;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_r <= '0;
      head_r        <= '0;
      tail_r        <= '0;
      ready_r       <= '1;
    end else begin
      entry_valid_r <= entry_valid_nxt;
      head_r        <= head_r ^ granted;
      tail_r        <= tail_r ^ push;
      for (int p = 0; p < GLB_PORTS; p++) begin
        ready_r[p] <= !(&entry_valid_nxt[p*SLOTS+:SLOTS]);
      end
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : gen_entry
    localparam int PORT = e / SLOTS;

    always_ff @(posedge clk) begin
      if (entry_push[e]) begin
        entry_we_r[e]   <= i_req[PORT].we;
        entry_addr_r[e] <= i_req[PORT].addr;
      end
    end

    // Read-only ports keep no write data
    if (GLB_WRITE_PORTS[PORT]) begin : gen_wdata
      glb_word_t wdata_r;

      always_ff @(posedge clk) begin
        if (entry_push[e]) begin
          wdata_r <= i_req[PORT].wdata;
        end
      end

      assign entry_wdata[e] = wdata_r;
    end else begin : gen_no_wdata
      assign entry_wdata[e] = '0;
    end
  end

  // SAME-WORD ORDER
  // An entry waits for every older entry of another port that addresses the
  // same word, when either of the two writes. The addresses are compared once,
  // when the younger entry arrives, and the wait ends when the older one is
  // granted. Requests that arrive in the same cycle are not ordered.
  logic [ENTRIES-1:0][ENTRIES-1:0] entry_wait;  // [younger][older]
  logic [ENTRIES-1:0]              entry_waits;

  for (genvar e = 0; e < ENTRIES; e++) begin : gen_order_row
    for (genvar o = 0; o < ENTRIES; o++) begin : gen_order_col
      if (ordered_pair(e / SLOTS, o / SLOTS)) begin : gen_pair
        logic conflict;
        logic wait_r;

        assign conflict = entry_valid_r[o] && !entry_leave[o]
            && (i_req[e/SLOTS].addr == entry_addr_r[o])
            && (i_req[e/SLOTS].we || entry_we_r[o]);

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            wait_r <= 1'b0;
          end else if (entry_push[e]) begin
            wait_r <= conflict;
          end else if (entry_leave[o]) begin
            wait_r <= 1'b0;
          end
        end

        assign entry_wait[e][o] = wait_r;
      end else begin : gen_no_pair
        assign entry_wait[e][o] = 1'b0;
      end
    end

    assign entry_waits[e] = |entry_wait[e];
  end

  // HEADS
  logic       [GLB_PORTS-1:0] head_valid;
  logic       [GLB_PORTS-1:0] head_free;
  logic       [GLB_PORTS-1:0] head_we;
  glb_addr_t  [GLB_PORTS-1:0] head_addr;
  glb_word_t  [GLB_PORTS-1:0] head_wdata;
  bank_idx_t  [GLB_PORTS-1:0] head_bank;
  bank_addr_t [GLB_PORTS-1:0] head_word;

  always_comb begin
    for (int p = 0; p < GLB_PORTS; p++) begin
      head_valid[p] = entry_valid_r[p*SLOTS+int'(head_r[p])];
      head_free[p]  = head_valid[p] && !entry_waits[p*SLOTS+int'(head_r[p])];
      head_we[p]    = entry_we_r[p*SLOTS+int'(head_r[p])];
      head_addr[p]  = entry_addr_r[p*SLOTS+int'(head_r[p])];
      head_wdata[p] = entry_wdata[p*SLOTS+int'(head_r[p])];
      head_bank[p]  = head_addr[p][GLB_BANK_ADDR_W+:BANK_W];
      head_word[p]  = head_addr[p][GLB_BANK_ADDR_W-1:0];
    end
  end

  // ARBITRATION
  logic [GLB_PORTS-1:0] bank_req  [GLB_BANKS];
  logic [GLB_PORTS-1:0] bank_grant[GLB_BANKS];

  for (genvar b = 0; b < GLB_BANKS; b++) begin : gen_arb
    logic [GLB_PORT_IDX_W-1:0] unused_grant_idx;

    always_comb begin
      for (int p = 0; p < GLB_PORTS; p++) begin
        bank_req[b][p] = head_free[p] && (head_bank[p] == BANK_W'(b));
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
        sel_we |= bank_grant[b][p] & head_we[p];
        sel_addr |= {GLB_BANK_ADDR_W{bank_grant[b][p]}} & head_word[p];
        sel_wdata |= {GLB_WORD_W{bank_grant[b][p]}} & head_wdata[p];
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
        read_s1_r[p] <= granted[p] && !head_we[p];
        read_s2_r[p] <= read_s1_r[p];
        rvalid_r[p]  <= read_s2_r[p];
      end
    end

    always_ff @(posedge clk) begin
      bank_s1_r[p] <= head_bank[p];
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
      stall_count += PORT_COUNT_W'(head_valid[p] && !granted[p]);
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
  // The oldest entries never wait, and one of them is granted within
  // GLB_PORTS cycles. A new entry has at most ENTRIES - 1 entries ahead of it.
  localparam int GRANT_BOUND = ENTRIES * GLB_PORTS;
  localparam int AGE_W = $clog2(GRANT_BOUND + 1);

  logic [GLB_PORTS-1:0][      3:0] wait_cycles_r;
  logic [  ENTRIES-1:0][AGE_W-1:0] entry_age_r;
  logic                            in_reset_r;

  for (genvar p = 0; p < GLB_PORTS; p++) begin : gen_port_checks
    logic                             refused_r;
    bz_glb_req_t                      last_req_r;
    logic        [GLB_RD_LATENCY-1:0] read_due_r;  // granted reads by age

    // Cycles a head has asked its bank without a grant
    always_ff @(posedge clk) begin
      if (!rst_n || !head_free[p] || granted[p]) begin
        wait_cycles_r[p] <= '0;
      end else begin
        wait_cycles_r[p] <= wait_cycles_r[p] + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        refused_r  <= 1'b0;
        read_due_r <= '0;
      end else begin
        refused_r  <= i_req_valid[p] && !o_req_ready[p];
        read_due_r <= {read_due_r[GLB_RD_LATENCY-2:0], granted[p] && !head_we[p]};
      end
      last_req_r <= i_req[p];
    end

    a_addr_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        !i_req_valid[p] || 32'(i_req[p].addr) < 32'(WORDS));

    if (!GLB_WRITE_PORTS[p]) begin : gen_read_port
      a_read_only :
      assert property (@(posedge clk) disable iff (!rst_n) !(i_req_valid[p] && i_req[p].we));
    end

    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        !refused_r || i_flush || (i_req_valid[p] && i_req[p] == last_req_r));

    a_granted_within_eight :
    assert property (@(posedge clk) disable iff (!rst_n) wait_cycles_r[p] < 4'(GLB_PORTS));

    a_grant_needs_free_head :
    assert property (@(posedge clk) disable iff (!rst_n) !granted[p] || head_free[p]);

    a_ready_with_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        !o_req_ready[p] || !(&entry_valid_r[p*SLOTS+:SLOTS]) || granted[p]);

    a_read_returns_after_grant :
    assert property (@(posedge clk) disable iff (!rst_n) o_rvalid[p] == read_due_r[GLB_RD_LATENCY-1]);
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : gen_entry_checks
    // Cycles from the handshake to the grant
    always_ff @(posedge clk) begin
      if (!rst_n || !entry_valid_r[e] || entry_leave[e]) begin
        entry_age_r[e] <= '0;
      end else begin
        entry_age_r[e] <= entry_age_r[e] + 1'b1;
      end
    end

    a_waits_on_valid_only :
    assert property (@(posedge clk) disable iff (!rst_n) (entry_wait[e] & ~entry_valid_r) == '0);

    a_granted_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n) entry_age_r[e] < AGE_W'(GRANT_BOUND));

    // Age order kept apart from the wait flags, over every address
    for (genvar o = 0; o < ENTRIES; o++) begin : gen_pair_checks
      if (ordered_pair(e / SLOTS, o / SLOTS)) begin : gen_ordered
        logic behind_r;

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            behind_r <= 1'b0;
          end else if (entry_push[e]) begin
            behind_r <= entry_valid_r[o] && !entry_leave[o];
          end else if (entry_leave[o]) begin
            behind_r <= 1'b0;
          end
        end

        a_same_word_in_order :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(entry_leave[e] && behind_r && entry_addr_r[e] == entry_addr_r[o]
              && (entry_we_r[e] || entry_we_r[o])));
      end
    end
  end

  always_ff @(posedge clk) begin
    in_reset_r <= !rst_n;
  end

  a_no_ready_in_reset :
  assert property (@(posedge clk) rst_n || o_req_ready == '0);

  a_no_read_data_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !in_reset_r || o_rvalid == '0);

  a_banks_power_of_two :
  assert property (@(posedge clk) (GLB_BANKS & (GLB_BANKS - 1)) == 0);
`endif

endmodule
