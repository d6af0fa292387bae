// APB register test of bz_csr against a register model written from the interface note.
`include "bz_tb_util.svh"
`include "bz_tb_apb.svh"

module tb_bz_csr #(
    parameter int ARRAY_ROWS = 16,
    parameter int ARRAY_COLS = 16,
    parameter int GLB_BANKS  = 32,
    parameter int PPU_LANES  = 32
);

  import bz_pkg::*;
  import bz_desc_pkg::*;
  import bz_csr_pkg::*;

  localparam int RANDOM_ACCESSES = 4000;
  localparam int HISTORY = 8;

  logic                            clk;
  logic                            rst_n;
  `BZ_TB_APB_SIGNALS
  bz_ctrl_t                        ctrl;
  bz_cmd_status_t                  status;
  bz_count_inc_t                   count_dma;
  bz_count_inc_t                   count_glb;
  bz_count_inc_t                   count_arr;
  logic                            irq;

  bz_csr #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .GLB_BANKS (GLB_BANKS),
      .PPU_LANES (PPU_LANES)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      `BZ_TB_APB_PORTS,
      .o_ctrl       (ctrl),
      .i_status     (status),
      .i_count_dma  (count_dma),
      .i_count_glb  (count_glb),
      .i_count_arr  (count_arr),
      .o_irq        (irq)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  `BZ_WATCHDOG("tb_bz_csr", 400000)

  int          errors = 0;

  // REGISTER MODEL
  // Model state is what the registers hold after the last clock edge.
  logic        m_enable;
  logic [39:0] m_ring_base;
  logic [ 4:0] m_ring_log2;
  logic [15:0] m_ring_tail;
  logic [39:0] m_rec_base;
  logic [ 2:0] m_irq_status;
  logic [ 2:0] m_irq_enable;
  logic [31:0] m_err_info;
  logic [15:0] m_err_index;
  logic [39:0] m_err_addr;
  logic        m_abort;
  logic        m_resume;
  logic        m_ring_reset;
  logic [63:0] m_count        [NUM_COUNTERS];
  logic [63:0] m_count_history[     HISTORY] [NUM_COUNTERS];
  logic        m_latch_valid;

  function automatic void model_reset();
    m_enable = 1'b0;
    m_ring_base = '0;
    m_ring_log2 = 5'd1;
    m_ring_tail = '0;
    m_rec_base = '0;
    m_irq_status = '0;
    m_irq_enable = '0;
    m_err_info = '0;
    m_err_index = '0;
    m_err_addr = '0;
    m_abort = 1'b0;
    m_resume = 1'b0;
    m_ring_reset = 1'b0;
    m_latch_valid = 1'b0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      m_count[i] = '0;
      for (int h = 0; h < HISTORY; h++) m_count_history[h][i] = '0;
    end
  endfunction

  function automatic bit is_counter(logic [11:0] addr);
    return addr >= 12'h100 && addr < 12'h100 + 12'(8 * NUM_COUNTERS) && addr[1:0] == 2'b00;
  endfunction

  function automatic int counter_index(logic [11:0] addr);
    return (int'(addr) - 'h100) / 8;
  endfunction

  // Readable value of a plain register, zero for unlisted addresses.
  function automatic logic [31:0] model_read(logic [11:0] addr);
    logic [31:0] value;
    value = '0;
    case (addr)
      12'h000: value = 32'h425A_0100;
      12'h004: value = {8'(PPU_LANES), 8'(GLB_BANKS), 8'(ARRAY_COLS), 8'(ARRAY_ROWS)};
      12'h008: value = {31'd0, m_enable};
      12'h00C: value = {29'd0, status.aborting, status.halted, status.busy};
      12'h010: value = {m_ring_base[31:7], 7'd0};
      12'h014: value = {24'd0, m_ring_base[39:32]};
      12'h018: value = {27'd0, m_ring_log2};
      12'h01C: value = {16'd0, m_ring_tail};
      12'h020: value = {16'd0, status.ring_head};
      12'h024: value = {m_rec_base[31:5], 5'd0};
      12'h028: value = {24'd0, m_rec_base[39:32]};
      12'h030: value = {29'd0, m_irq_status};
      12'h034: value = {29'd0, m_irq_enable};
      12'h040: value = m_err_info;
      12'h044: value = {16'd0, m_err_index};
      12'h048: value = m_err_addr[31:0];
      12'h04C: value = {24'd0, m_err_addr[39:32]};
      default: value = '0;
    endcase
    return value;
  endfunction

  // The register functions below use case lists, which the gate-level run
  // in Icarus Verilog compiles.
  function automatic bit model_listed(logic [11:0] addr);
    case (addr)
      12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h018, 12'h01C, 12'h020, 12'h024,
          12'h028, 12'h030, 12'h034, 12'h040, 12'h044, 12'h048, 12'h04C:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit model_writable(logic [11:0] addr);
    case (addr)
      12'h008, 12'h010, 12'h014, 12'h018, 12'h01C, 12'h024, 12'h028, 12'h030, 12'h034: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit model_locked(logic [11:0] addr);
    case (addr)
      12'h010, 12'h014, 12'h018, 12'h024, 12'h028: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [4:0] clamp_log2(logic [4:0] data);
    logic [4:0] value;
    value = data[4:0];
    if (value < 5'd1) return 5'd1;
    if (value > 5'd15) return 5'd15;
    return value;
  endfunction

  // MONITOR
  // Runs before the registers update at each edge, so it sees the state and
  // inputs of the cycle that ends.
  int          cycle;
  int          access_cycle;
  logic [31:0] read_candidate       [           2];
  bit          error_candidate      [           2];
  int          completed;
  int          set_clear_collisions;
  int          slverr_count;
  logic [63:0] inc_now              [NUM_COUNTERS];

  function automatic void collect_increments();
    inc_now[CNT_CYCLES] = 64'(status.busy);
    inc_now[CNT_DRAM_RD] = 64'(count_dma.dram_rd) + 64'(count_glb.dram_rd) + 64'(count_arr.dram_rd);
    inc_now[CNT_DRAM_WR] = 64'(count_dma.dram_wr) + 64'(count_glb.dram_wr) + 64'(count_arr.dram_wr);
    inc_now[CNT_GLB] = 64'(count_dma.glb) + 64'(count_glb.glb) + 64'(count_arr.glb);
    inc_now[CNT_ARRAY] = 64'(count_dma.array) + 64'(count_glb.array) + 64'(count_arr.array);
    inc_now[CNT_RF] = 64'(count_dma.rf) + 64'(count_glb.rf) + 64'(count_arr.rf);
    inc_now[CNT_MACS] = 64'(count_dma.macs) + 64'(count_glb.macs) + 64'(count_arr.macs);
    inc_now[CNT_STALL_AXI] = 64'(count_dma.stall_axi) + 64'(count_glb.stall_axi)
        + 64'(count_arr.stall_axi);
    inc_now[CNT_STALL_GLB] = 64'(count_dma.stall_glb) + 64'(count_glb.stall_glb)
        + 64'(count_arr.stall_glb);
    inc_now[CNT_STALL_PE] = 64'(count_dma.stall_pe) + 64'(count_glb.stall_pe)
        + 64'(count_arr.stall_pe);
  endfunction

  // A counter read returns the value of some cycle close to the access. The
  // values that match a lower-half read are kept for the next upper-half read.
  logic [63:0] lo_candidates[HISTORY];
  int lo_count;

  function automatic bit check_counter_read(logic [3:0] index, bit high, logic [31:0] data);
    bit found;
    found = 1'b0;
    if (!high) begin
      lo_count = 0;
      for (int h = 0; h < HISTORY; h++) begin
        if (m_count_history[h][index][31:0] == data) begin
          lo_candidates[lo_count] = m_count_history[h][index];
          lo_count++;
          found = 1'b1;
        end
      end
      m_latch_valid = found;
    end else begin
      if (!m_latch_valid) return 1'b1;
      for (int k = 0; k < lo_count; k++) begin
        if (lo_candidates[k][63:32] == data) found = 1'b1;
      end
    end
    return found;
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      cycle++;

      if (!rst_n) begin
        `BZ_CHECK(!pready, "PREADY high in reset")
        `BZ_CHECK(!irq, "o_irq high in reset")
        model_reset();
        access_cycle = 0;
      end else begin
        // control outputs
        `BZ_CHECK(ctrl.enable == m_enable, "CTRL.ENABLE output")
        `BZ_CHECK(ctrl.abort == m_abort, "abort pulse")
        `BZ_CHECK(ctrl.resume == m_resume, "resume pulse")
        `BZ_CHECK(ctrl.ring_reset == m_ring_reset, "ring_reset pulse")
        `BZ_CHECK(ctrl.ring_base == m_ring_base, "ring_base output")
        `BZ_CHECK(ctrl.ring_log2 == m_ring_log2, "ring_log2 output")
        `BZ_CHECK(ctrl.ring_tail == m_ring_tail, "ring_tail output")
        `BZ_CHECK(ctrl.rec_base == m_rec_base, "rec_base output")
        `BZ_CHECK(irq == |(m_irq_status & m_irq_enable), $sformatf(
                  "o_irq %0b, status %b enable %b", irq, m_irq_status, m_irq_enable))

        // counter history, newest first
        for (int h = HISTORY - 1; h > 0; h--) begin
          for (int i = 0; i < NUM_COUNTERS; i++) m_count_history[h][i] = m_count_history[h-1][i];
        end
        for (int i = 0; i < NUM_COUNTERS; i++) m_count_history[0][i] = m_count[i];

        m_abort = 1'b0;
        m_resume = 1'b0;
        m_ring_reset = 1'b0;

        // APB access phases
        if (psel && penable) begin
          bit ok;
          bit counter;
          int index;
          bit high;
          logic [31:0] value;
          bit error;

          value = model_read(paddr);
          ok = model_listed(paddr);
          counter = is_counter(paddr);
          index = counter_index(paddr);
          high = paddr[2];
          error = !(ok || counter) || (pwrite && (!model_writable(paddr) || pstrb != 4'hf ||
                                                  (model_locked(paddr) && status.busy)));
          if (access_cycle < 2) begin
            read_candidate[access_cycle]  = pwrite ? 32'd0 : value;
            error_candidate[access_cycle] = error;
          end
          `BZ_CHECK(pready == (access_cycle == 1), $sformatf("PREADY %0b in access cycle %0d",
                                                             pready, access_cycle))
          access_cycle++;

          if (pready) begin
            completed++;
            access_cycle = 0;
            `BZ_CHECK(pslverr == error_candidate[0] || pslverr == error_candidate[1],
                      $sformatf("PSLVERR %0b at 0x%03h write %0b strobe %h", pslverr, paddr,
                                pwrite, pstrb))
            if (pslverr) slverr_count++;
            if (!pwrite && !pslverr) begin
              if (counter) begin
                `BZ_CHECK(check_counter_read(4'(index), high, prdata),
                              $sformatf("counter %0d %s read 0x%08h matches no recent value",
                                        index, high ? "HI" : "LO", prdata))
              end else begin
                `BZ_CHECK(
                    prdata == read_candidate[0] || prdata == read_candidate[1], $sformatf(
                    "read 0x%03h returned 0x%08h, expected 0x%08h", paddr, prdata, read_candidate[1]
                    ))
              end
            end

            // register effects of a write that completed without error
            if (pwrite && !pslverr) begin
              case (paddr)
                12'h008: begin
                  m_enable = pwdata[0];
                  m_abort  = pwdata[1];
                  m_resume = pwdata[2];
                  if (pwdata[3]) begin
                    for (int i = 0; i < NUM_COUNTERS; i++) m_count[i] = '0;
                  end
                end
                12'h010: begin
                  m_ring_base[31:7] = pwdata[31:7];
                  m_ring_tail = '0;
                  m_ring_reset = 1'b1;
                end
                12'h014: begin
                  m_ring_base[39:32] = pwdata[7:0];
                  m_ring_tail = '0;
                  m_ring_reset = 1'b1;
                end
                12'h018: begin
                  m_ring_log2  = clamp_log2(pwdata[4:0]);
                  m_ring_tail  = '0;
                  m_ring_reset = 1'b1;
                end
                12'h01C: m_ring_tail = pwdata[15:0];
                12'h024: m_rec_base[31:5] = pwdata[31:5];
                12'h028: m_rec_base[39:32] = pwdata[7:0];
                12'h030: begin
                  if (|(pwdata[2:0] &{status.ev_abort_done, status.ev_error, status.ev_done})) begin
                    set_clear_collisions++;
                  end
                  m_irq_status = m_irq_status & ~pwdata[2:0];
                end
                12'h034: m_irq_enable = pwdata[2:0];
                default: ;
              endcase
            end
          end
        end else begin
          access_cycle = 0;
        end

        // events win over a clear in the same cycle
        m_irq_status |= {status.ev_abort_done, status.ev_error, status.ev_done};
        if (status.err_valid) begin
          m_err_info  = {14'd0, status.err_resp, status.err_detail, status.err_status};
          m_err_index = status.err_index;
          m_err_addr  = status.err_addr;
        end

        // counters, unless a clear dropped this cycle's increments
        if (!(psel && penable && pready && pwrite && !pslverr && paddr == 12'h008 && pwdata[3]))
          begin
          collect_increments();
          for (int i = 0; i < NUM_COUNTERS; i++) m_count[i] += inc_now[i];
        end
      end
    end
  end

  // APB DRIVER
  task automatic apb(input logic [11:0] addr, input bit write, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] rdata, output bit slverr);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'(($urandom));
    pstrb = strobe;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (!pready);
    rdata  = prdata;
    slverr = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused_rdata;
    bit slverr;
    apb(addr, 1'b1, data, 4'hf, unused_rdata, slverr);
    `BZ_CHECK(!slverr, $sformatf("write to 0x%03h refused", addr))
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    apb(addr, 1'b0, '0, 4'h0, data, slverr);
    `BZ_CHECK(!slverr, $sformatf("read of 0x%03h refused", addr))
  endtask

  task automatic expect_error(input logic [11:0] addr, input bit write, input logic [3:0] strobe,
                              input string what);
    logic [31:0] unused_rdata;
    bit slverr;
    apb(addr, write, 32'hffff_ffff, strobe, unused_rdata, slverr);
    `BZ_CHECK(slverr, {"no PSLVERR for ", what})
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // STATUS AND COUNT STIMULUS
  int unsigned event_percent = 0;
  int unsigned count_mode = 0;  // 0 off, 1 random, 2 largest
  bit          status_random = 1'b0;
  bit          busy_value = 1'b0;
  bit          force_done = 1'b0;

  function automatic bz_count_inc_t random_count(int unsigned mode);
    bz_count_inc_t value;
    value = '0;
    if (mode == 1) begin
      value.dram_rd = ($urandom_range(0, 1) == 1) ? 7'd32 : 7'd0;
      value.dram_wr = ($urandom_range(0, 1) == 1) ? 7'd32 : 7'd0;
      value.glb = 9'($urandom_range(0, 8) * 32);
      value.array = 16'($urandom);
      value.rf = 16'($urandom);
      value.macs = 13'($urandom_range(0, 2048));
      value.stall_axi = 1'($urandom);
      value.stall_glb = 4'($urandom_range(0, 8));
      value.stall_pe = 9'($urandom_range(0, 256));
    end else if (mode == 2) begin
      value = '1;
    end
    return value;
  endfunction

  initial begin
    forever begin
      @(negedge clk);
      count_dma <= random_count(count_mode);
      count_glb <= random_count(count_mode);
      count_arr <= random_count(count_mode);
      status.ev_done <= force_done || ($urandom_range(0, 99) < event_percent);
      force_done = 1'b0;
      status.ev_error <= ($urandom_range(0, 99) < event_percent);
      status.ev_abort_done <= ($urandom_range(0, 99) < event_percent);
      status.err_valid <= status_random && ($urandom_range(0, 49) == 0);
      status.err_status <= 8'($urandom);
      status.err_detail <= 8'($urandom);
      status.err_resp <= axi_resp_e'($urandom);
      status.err_index <= 16'($urandom);
      status.err_addr <= {8'($urandom), 32'($urandom)};
      // Status bits change only between accesses, so a read sees one value.
      if (status_random && !psel) begin
        status.ring_head <= 16'($urandom);
        status.halted <= 1'($urandom);
        status.aborting <= 1'($urandom);
        if ($urandom_range(0, 9) == 0) status.busy <= !status.busy;
      end else if (!status_random) begin
        status.busy <= busy_value;
      end
    end
  end

  // ADDRESS MIX
  logic [11:0] listed[] = '{
      12'h000,
      12'h004,
      12'h008,
      12'h00C,
      12'h010,
      12'h014,
      12'h018,
      12'h01C,
      12'h020,
      12'h024,
      12'h028,
      12'h030,
      12'h034,
      12'h040,
      12'h044,
      12'h048,
      12'h04C
  };

  function automatic logic [11:0] random_address();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 60) return listed[$urandom_range(0, listed.size()-1)];
    if (pick < 80) return 12'h100 + 12'($urandom_range(0, 2 * NUM_COUNTERS - 1) * 4);
    if (pick < 90) return 12'($urandom_range(0, 12'h150));
    return 12'($urandom);
  endfunction

  function automatic logic [31:0] random_write_data(logic [11:0] addr);
    logic [31:0] data;
    data = $urandom;
    // Keep the engine quiet most of the time and the size field near its limits.
    if (addr == 12'h008 && $urandom_range(0, 3) != 0) data[3:1] = '0;
    if (addr == 12'h018) data[4:0] = 5'($urandom_range(0, 20));
    return data;
  endfunction

  // SEQUENCE
  logic [31:0] data;
  logic [31:0] hi_value;
  bit          slverr;
  int          wraps_seen;

  task automatic check_reset_values();
    for (int i = 0; i < listed.size(); i++) begin
      apb_read(listed[i], data);
      `BZ_CHECK(data == model_read(listed[i]), $sformatf(
                "reset value of 0x%03h is 0x%08h", listed[i], data))
    end
    for (int i = 0; i < 2 * NUM_COUNTERS; i++) begin
      apb_read(12'h100 + 12'(4 * i), data);
      `BZ_CHECK(data == 0, $sformatf("counter word %0d is 0x%08h after reset", i, data))
    end
  endtask

  task automatic reset_block(input int cycles);
    rst_n <= 1'b0;
    idle(cycles);
    rst_n <= 1'b1;
  endtask

  initial begin
    `BZ_SEED
    cycle = 0;
    completed = 0;
    set_clear_collisions = 0;
    slverr_count = 0;
    wraps_seen = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    count_dma = '0;
    count_glb = '0;
    count_arr = '0;
    status = '0;
    rst_n = 1'b0;
    model_reset();
    idle(5);

    // access in the first cycle after reset
    rst_n <= 1'b1;
    apb_read(12'h000, data);
    `BZ_CHECK(data == 32'h425A_0100, $sformatf("ID read right after reset is 0x%08h", data))
    check_reset_values();

    // error responses
    expect_error(12'h02C, 1'b0, 4'h0, "an unlisted read");
    expect_error(12'h050, 1'b1, 4'hf, "an unlisted write");
    expect_error(12'h00A, 1'b0, 4'h0, "a misaligned read");
    expect_error(12'h000, 1'b1, 4'hf, "a write to ID");
    expect_error(12'h00C, 1'b1, 4'hf, "a write to STATUS");
    expect_error(12'h020, 1'b1, 4'hf, "a write to RING_HEAD");
    expect_error(12'h100, 1'b1, 4'hf, "a write to a counter");
    expect_error(12'h150, 1'b0, 4'h0, "a read past the counters");
    expect_error(12'h034, 1'b1, 4'h7, "a partial strobe");
    expect_error(12'h01C, 1'b1, 4'h0, "an empty strobe");
    check_reset_values();

    // ring registers are locked while busy
    busy_value = 1'b1;
    idle(2);
    expect_error(12'h010, 1'b1, 4'hf, "RING_BASE_LO while busy");
    expect_error(12'h014, 1'b1, 4'hf, "RING_BASE_HI while busy");
    expect_error(12'h018, 1'b1, 4'hf, "RING_SIZE while busy");
    expect_error(12'h024, 1'b1, 4'hf, "REC_BASE_LO while busy");
    expect_error(12'h028, 1'b1, 4'hf, "REC_BASE_HI while busy");
    apb(12'h01C, 1'b1, 32'h0000_0005, 4'hf, data, slverr);
    `BZ_CHECK(!slverr, "RING_TAIL write refused while busy")
    busy_value = 1'b0;
    idle(2);
    apb_write(12'h010, 32'hffff_ffff);
    apb_write(12'h018, 32'd0);
    apb_write(12'h018, 32'd31);

    // event and clearing write in the same cycle: issue the clear and raise
    // DONE exactly in its completion cycle
    apb_write(12'h034, 32'h7);
    fork
      apb_write(12'h030, 32'h1);
      begin
        @(negedge clk);
        @(posedge clk);
        force_done = 1'b1;
      end
    join
    apb_read(12'h030, data);
    `BZ_CHECK(data[0], "DONE cleared although set in the same cycle")

    // random register traffic with random events and counts
    status_random = 1'b1;
    event_percent = 5;
    count_mode = 1;
    for (int i = 0; i < RANDOM_ACCESSES; i++) begin
      logic [11:0] addr;
      logic [3:0] strobe;
      bit write;
      addr   = random_address();
      write  = $urandom_range(0, 2) == 0;
      strobe = ($urandom_range(0, 9) == 0) ? 4'($urandom) : (write ? 4'hf : 4'h0);
      apb(addr, write, random_write_data(addr), strobe, data, slverr);
      if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 3));
      if ($urandom_range(0, 999) == 0) begin
        reset_block($urandom_range(1, 4));
        apb_read(12'h008, data);
      end
    end

    // quiet counters give exact values
    status_random = 1'b0;
    event_percent = 0;
    busy_value = 1'b0;
    count_mode = 0;
    idle(4);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      apb_read(12'h100 + 12'(8 * i), data);
      apb_read(12'h104 + 12'(8 * i), hi_value);
    end

    // clear with counts running, then stop and compare
    count_mode = 1;
    idle(20);
    apb_write(12'h008, 32'h8);
    idle(7);
    count_mode = 0;
    idle(4);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      apb_read(12'h100 + 12'(8 * i), data);
      apb_read(12'h104 + 12'(8 * i), hi_value);
    end

    // carry into the upper half: the largest increments wrap the lower half
    // of ARRAY every 21,846 cycles, and reads around each wrap move by one
    // cycle so that one of them meets the cycle with the carry still pending
    count_mode = 2;
    busy_value = 1'b1;
    for (int wrap = 0; wrap < 7; wrap++) begin
      do @(negedge clk); while (m_count[CNT_ARRAY][31:0] < 32'hffff_ffff - 32'd30 * 32'd196605);
      idle(wrap % 6);
      repeat (12) begin
        apb_read(12'h100 + 12'(8 * CNT_ARRAY), data);
        apb_read(12'h104 + 12'(8 * CNT_ARRAY), hi_value);
      end
      if (32'(wraps_seen) < hi_value) wraps_seen = int'(hi_value);
    end
    apb_read(12'h100 + 12'(8 * CNT_CYCLES), data);
    apb_read(12'h104 + 12'(8 * CNT_CYCLES), hi_value);
    count_mode = 0;
    busy_value = 1'b0;
    idle(4);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      apb_read(12'h100 + 12'(8 * i), data);
      apb_read(12'h104 + 12'(8 * i), hi_value);
    end

    // reset in the middle of an access, then an access in the first cycle after it
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 12'h034;
    pwdata = 32'h7;
    pstrb = 4'hf;
    @(negedge clk);
    penable = 1'b1;
    rst_n <= 1'b0;
    idle(3);
    psel = 1'b0;
    penable = 1'b0;
    rst_n <= 1'b1;
    apb_read(12'h034, data);
    `BZ_CHECK(data == 0, "write cut by reset changed IRQ_ENABLE")
    check_reset_values();

    $display("accesses %0d, PSLVERR %0d, set-and-clear collisions %0d, upper-half wraps %0d",
             completed, slverr_count, set_clear_collisions, wraps_seen);
    `BZ_CHECK(set_clear_collisions > 0, "no event met a clearing write")
    `BZ_CHECK(wraps_seen >= 7, "counter upper half did not advance with every wrap")
    `BZ_FINISH("tb_bz_csr")
  end

endmodule
