// APB register file, interrupt status and access counters.
module bz_csr
  import bz_pkg::*;
  import bz_desc_pkg::*;
  import bz_csr_pkg::*;
#(
    parameter int ARRAY_ROWS = 16,
    parameter int ARRAY_COLS = 16,
    parameter int GLB_BANKS  = 32,
    parameter int PPU_LANES  = 32
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            i_apb_psel,
    input  logic                            i_apb_penable,
    input  logic                            i_apb_pwrite,
    input  logic           [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic           [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic           [APB_STRB_W-1:0] i_apb_pstrb,
    input  logic           [           2:0] i_apb_pprot,
    output logic           [APB_DATA_W-1:0] o_apb_prdata,
    output logic                            o_apb_pready,
    output logic                            o_apb_pslverr,
    output bz_ctrl_t                        o_ctrl,
    input  bz_cmd_status_t                  i_status,
    input  bz_count_inc_t                   i_count_dma,
    input  bz_count_inc_t                   i_count_glb,
    input  bz_count_inc_t                   i_count_arr,
    output logic                            o_irq
);

  localparam int INC_W = 18;
  localparam int COUNTER_IDX_W = 4;
  localparam logic [31:0] CONFIG_VALUE = {
    8'(PPU_LANES), 8'(GLB_BANKS), 8'(ARRAY_COLS), 8'(ARRAY_ROWS)
  };

  typedef enum logic [3:0] {
    WR_NONE,
    WR_CTRL,
    WR_RING_BASE_LO,
    WR_RING_BASE_HI,
    WR_RING_SIZE,
    WR_RING_TAIL,
    WR_REC_BASE_LO,
    WR_REC_BASE_HI,
    WR_IRQ_STATUS,
    WR_IRQ_ENABLE
  } write_target_e;

  // REGISTERS
  logic                            pready_r;
  logic                            pslverr_r;
  logic          [ APB_DATA_W-1:0] prdata_r;
  write_target_e                   write_target_r;
  logic                            latch_pending_r;
  logic          [           31:0] latch_hi_r;
  logic          [           31:0] snap_hi_r;
  logic                            snap_carry_r;

  logic                            enable_r;
  logic                            abort_r;
  logic                            resume_r;
  logic                            ring_reset_r;
  logic          [ AXI_ADDR_W-1:7] ring_base_r;
  logic          [RING_LOG2_W-1:0] ring_log2_r;
  ring_index_t                     ring_tail_r;
  logic          [ AXI_ADDR_W-1:5] rec_base_r;
  logic          [   IRQ_BITS-1:0] irq_status_r;
  logic          [   IRQ_BITS-1:0] irq_enable_r;
  logic          [            7:0] err_status_r;
  logic          [            7:0] err_detail_r;
  logic          [ AXI_RESP_W-1:0] err_resp_r;
  ring_index_t                     err_index_r;
  logic          [ AXI_ADDR_W-1:0] err_addr_r;

  // PPROT carries no meaning for this block.
  logic                            unused_pprot;
  assign unused_pprot = ^i_apb_pprot;

  // APB PHASES
  logic access_first;
  logic access_done;
  logic write_done;

  assign access_first = i_apb_psel && i_apb_penable && !pready_r;
  assign access_done  = i_apb_psel && i_apb_penable && pready_r;
  assign write_done   = access_done && i_apb_pwrite && !pslverr_r;

  // COUNTER INCREMENTS
  logic [NUM_COUNTERS-1:0][INC_W-1:0] inc_sum;
  logic [NUM_COUNTERS-1:0][INC_W-1:0] inc_r;
  logic                               count_clear;
  logic [NUM_COUNTERS-1:0][     31:0] count_lo;
  logic [NUM_COUNTERS-1:0][     31:0] count_hi;
  logic [NUM_COUNTERS-1:0]            count_carry;

  always_comb begin
    inc_sum[CNT_CYCLES] = INC_W'(i_status.busy);
    inc_sum[CNT_DRAM_RD] = INC_W'(i_count_dma.dram_rd) + INC_W'(i_count_glb.dram_rd)
        + INC_W'(i_count_arr.dram_rd);
    inc_sum[CNT_DRAM_WR] = INC_W'(i_count_dma.dram_wr) + INC_W'(i_count_glb.dram_wr)
        + INC_W'(i_count_arr.dram_wr);
    inc_sum[CNT_GLB] = INC_W'(i_count_dma.glb) + INC_W'(i_count_glb.glb) + INC_W'(i_count_arr.glb);
    inc_sum[CNT_ARRAY] = INC_W'(i_count_dma.array) + INC_W'(i_count_glb.array)
        + INC_W'(i_count_arr.array);
    inc_sum[CNT_RF] = INC_W'(i_count_dma.rf) + INC_W'(i_count_glb.rf) + INC_W'(i_count_arr.rf);
    inc_sum[CNT_MACS] = INC_W'(i_count_dma.macs) + INC_W'(i_count_glb.macs)
        + INC_W'(i_count_arr.macs);
    inc_sum[CNT_STALL_AXI] = INC_W'(i_count_dma.stall_axi) + INC_W'(i_count_glb.stall_axi)
        + INC_W'(i_count_arr.stall_axi);
    inc_sum[CNT_STALL_GLB] = INC_W'(i_count_dma.stall_glb) + INC_W'(i_count_glb.stall_glb)
        + INC_W'(i_count_arr.stall_glb);
    inc_sum[CNT_STALL_PE] = INC_W'(i_count_dma.stall_pe) + INC_W'(i_count_glb.stall_pe)
        + INC_W'(i_count_arr.stall_pe);
  end

  assign count_clear = write_done && (write_target_r == WR_CTRL) && i_apb_pwdata[CTRL_CNT_CLEAR];

  // The sum of the three units is registered before the counter adders.
  always_ff @(posedge clk) begin
    if (!rst_n || count_clear) begin
      inc_r <= '0;
    end else begin
      inc_r <= inc_sum;
    end
  end

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : gen_counter
    bz_csr_counter #(
        .INC_W(INC_W)
    ) u_counter (
        .clk    (clk),
        .rst_n  (rst_n),
        .i_clear(count_clear),
        .i_inc  (inc_r[i]),
        .o_lo   (count_lo[i]),
        .o_hi   (count_hi[i]),
        .o_carry(count_carry[i])
    );
  end

  // ADDRESS DECODE
  logic                              addr_is_counter;
  logic          [COUNTER_IDX_W-1:0] counter_idx;
  logic          [COUNTER_IDX_W-1:0] counter_sel;
  logic                              counter_hi_half;
  logic                              read_hit;
  logic          [   APB_DATA_W-1:0] read_data;
  logic                              read_only;
  write_target_e                     write_target;
  logic                              ring_locked;

  assign counter_idx = i_apb_paddr[COUNTER_IDX_W+2:3];
  assign counter_sel = (32'(counter_idx) < NUM_COUNTERS) ? counter_idx : '0;
  assign counter_hi_half = i_apb_paddr[2];
  assign addr_is_counter = (i_apb_paddr[APB_ADDR_W-1:8] == REG_COUNTER_BASE[APB_ADDR_W-1:8])
      && (i_apb_paddr[7:COUNTER_IDX_W+3] == '0) && (i_apb_paddr[1:0] == 2'b00)
      && (32'(counter_idx) < NUM_COUNTERS);

  always_comb begin
    read_hit = 1'b1;
    read_only = 1'b0;
    read_data = '0;
    write_target = WR_NONE;

    unique case (i_apb_paddr)
      REG_ID: begin
        read_data = BZ_ID_VALUE;
        read_only = 1'b1;
      end
      REG_CONFIG: begin
        read_data = CONFIG_VALUE;
        read_only = 1'b1;
      end
      REG_CTRL: begin
        read_data[CTRL_ENABLE] = enable_r;
        write_target = WR_CTRL;
      end
      REG_STATUS: begin
        read_data[STATUS_BUSY] = i_status.busy;
        read_data[STATUS_HALTED] = i_status.halted;
        read_data[STATUS_ABORTING] = i_status.aborting;
        read_only = 1'b1;
      end
      REG_RING_BASE_LO: begin
        read_data[31:7] = ring_base_r[31:7];
        write_target = WR_RING_BASE_LO;
      end
      REG_RING_BASE_HI: begin
        read_data[7:0] = ring_base_r[AXI_ADDR_W-1:32];
        write_target   = WR_RING_BASE_HI;
      end
      REG_RING_SIZE: begin
        read_data[RING_LOG2_W-1:0] = ring_log2_r;
        write_target = WR_RING_SIZE;
      end
      REG_RING_TAIL: begin
        read_data[RING_INDEX_W-1:0] = ring_tail_r;
        write_target = WR_RING_TAIL;
      end
      REG_RING_HEAD: begin
        read_data[RING_INDEX_W-1:0] = i_status.ring_head;
        read_only = 1'b1;
      end
      REG_REC_BASE_LO: begin
        read_data[31:5] = rec_base_r[31:5];
        write_target = WR_REC_BASE_LO;
      end
      REG_REC_BASE_HI: begin
        read_data[7:0] = rec_base_r[AXI_ADDR_W-1:32];
        write_target   = WR_REC_BASE_HI;
      end
      REG_IRQ_STATUS: begin
        read_data[IRQ_BITS-1:0] = irq_status_r;
        write_target = WR_IRQ_STATUS;
      end
      REG_IRQ_ENABLE: begin
        read_data[IRQ_BITS-1:0] = irq_enable_r;
        write_target = WR_IRQ_ENABLE;
      end
      REG_ERR_INFO: begin
        read_data = {14'd0, err_resp_r, err_detail_r, err_status_r};
        read_only = 1'b1;
      end
      REG_ERR_INDEX: begin
        read_data[RING_INDEX_W-1:0] = err_index_r;
        read_only = 1'b1;
      end
      REG_ERR_ADDR_LO: begin
        read_data = err_addr_r[31:0];
        read_only = 1'b1;
      end
      REG_ERR_ADDR_HI: begin
        read_data[7:0] = err_addr_r[AXI_ADDR_W-1:32];
        read_only = 1'b1;
      end
      default: begin
        read_only = 1'b1;
        if (!addr_is_counter) begin
          read_hit = 1'b0;
        end else if (counter_hi_half) begin
          read_data = latch_hi_r;
        end else begin
          read_data = count_lo[counter_sel];
        end
      end
    endcase
  end

  assign ring_locked = i_status.busy && (write_target inside {WR_RING_BASE_LO, WR_RING_BASE_HI,
      WR_RING_SIZE, WR_REC_BASE_LO, WR_REC_BASE_HI});

  // APB RESPONSE
  // Decode and read data are registered in the first access cycle and
  // returned with PREADY in the second.
  logic access_error;
  logic counter_lo_read;

  assign access_error = !read_hit
      || (i_apb_pwrite && (read_only || (i_apb_pstrb != '1) || ring_locked));
  assign counter_lo_read = addr_is_counter && !counter_hi_half && !i_apb_pwrite;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready_r        <= 1'b0;
      pslverr_r       <= 1'b0;
      prdata_r        <= '0;
      write_target_r  <= WR_NONE;
      latch_pending_r <= 1'b0;
      snap_hi_r       <= '0;
      snap_carry_r    <= 1'b0;
    end else begin
      pready_r        <= access_first;
      latch_pending_r <= access_first && counter_lo_read;
      if (access_first) begin
        pslverr_r      <= access_error;
        prdata_r       <= (i_apb_pwrite || access_error) ? '0 : read_data;
        write_target_r <= access_error ? WR_NONE : write_target;
        snap_hi_r      <= count_hi[counter_sel];
        snap_carry_r   <= count_carry[counter_sel];
      end else if (access_done) begin
        pslverr_r      <= 1'b0;
        prdata_r       <= '0;
        write_target_r <= WR_NONE;
      end
    end
  end

  // The upper half is completed with its pending carry one cycle after the
  // snapshot, which keeps the 32-bit incrementer off the read mux path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latch_hi_r <= '0;
    end else if (latch_pending_r) begin
      latch_hi_r <= snap_hi_r + 32'(snap_carry_r);
    end
  end

  assign o_apb_pready  = pready_r && rst_n;
  assign o_apb_prdata  = prdata_r;
  assign o_apb_pslverr = pslverr_r && pready_r;

  // CONTROL REGISTERS
  logic [RING_LOG2_W-1:0] ring_log2_wr;

  always_comb begin
    ring_log2_wr = i_apb_pwdata[RING_LOG2_W-1:0];
    if (ring_log2_wr < RING_LOG2_W'(RING_LOG2_MIN)) begin
      ring_log2_wr = RING_LOG2_W'(RING_LOG2_MIN);
    end else if (ring_log2_wr > RING_LOG2_W'(RING_LOG2_MAX)) begin
      ring_log2_wr = RING_LOG2_W'(RING_LOG2_MAX);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_r     <= 1'b0;
      abort_r      <= 1'b0;
      resume_r     <= 1'b0;
      ring_reset_r <= 1'b0;
      ring_base_r  <= '0;
      ring_log2_r  <= RING_LOG2_W'(RING_LOG2_MIN);
      ring_tail_r  <= '0;
      rec_base_r   <= '0;
      irq_enable_r <= '0;
    end else begin
      abort_r      <= 1'b0;
      resume_r     <= 1'b0;
      ring_reset_r <= 1'b0;
      if (write_done) begin
        unique case (write_target_r)
          WR_CTRL: begin
            enable_r <= i_apb_pwdata[CTRL_ENABLE];
            abort_r  <= i_apb_pwdata[CTRL_ABORT];
            resume_r <= i_apb_pwdata[CTRL_RESUME];
          end
          WR_RING_BASE_LO: begin
            ring_base_r[31:7] <= i_apb_pwdata[31:7];
            ring_tail_r       <= '0;
            ring_reset_r      <= 1'b1;
          end
          WR_RING_BASE_HI: begin
            ring_base_r[AXI_ADDR_W-1:32] <= i_apb_pwdata[7:0];
            ring_tail_r                  <= '0;
            ring_reset_r                 <= 1'b1;
          end
          WR_RING_SIZE: begin
            ring_log2_r  <= ring_log2_wr;
            ring_tail_r  <= '0;
            ring_reset_r <= 1'b1;
          end
          WR_RING_TAIL:    ring_tail_r <= i_apb_pwdata[RING_INDEX_W-1:0];
          WR_REC_BASE_LO:  rec_base_r[31:5] <= i_apb_pwdata[31:5];
          WR_REC_BASE_HI:  rec_base_r[AXI_ADDR_W-1:32] <= i_apb_pwdata[7:0];
          WR_IRQ_ENABLE:   irq_enable_r <= i_apb_pwdata[IRQ_BITS-1:0];
          default: ;
        endcase
      end
    end
  end

  assign o_ctrl = '{
          enable: enable_r,
          abort: abort_r,
          resume: resume_r,
          ring_reset: ring_reset_r,
          ring_base: {ring_base_r, 7'd0},
          ring_log2: ring_log2_r,
          ring_tail: ring_tail_r,
          rec_base: {rec_base_r, 5'd0}
      };

  // INTERRUPT STATUS
  // An event wins over a clearing write in the same cycle.
  logic [IRQ_BITS-1:0] irq_events;
  logic [IRQ_BITS-1:0] irq_clear;

  always_comb begin
    irq_events = '0;
    irq_events[IRQ_DONE] = i_status.ev_done;
    irq_events[IRQ_ERROR] = i_status.ev_error;
    irq_events[IRQ_ABORT_DONE] = i_status.ev_abort_done;
    irq_clear = '0;
    if (write_done && (write_target_r == WR_IRQ_STATUS)) begin
      irq_clear = i_apb_pwdata[IRQ_BITS-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_r <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_events;
    end
  end

  assign o_irq = rst_n && |(irq_status_r & irq_enable_r);

  // ERROR REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_status_r <= '0;
      err_detail_r <= '0;
      err_resp_r   <= '0;
      err_index_r  <= '0;
      err_addr_r   <= '0;
    end else if (i_status.err_valid) begin
      err_status_r <= i_status.err_status;
      err_detail_r <= i_status.err_detail;
      err_resp_r   <= i_status.err_resp;
      err_index_r  <= i_status.err_index;
      err_addr_r   <= i_status.err_addr;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pready_r |=> !pready_r);

  a_pready_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n) pready_r |-> $past(access_first));

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) o_apb_pslverr |-> o_apb_pready);

  a_ring_log2_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_log2_r >= RING_LOG2_W'(RING_LOG2_MIN) && ring_log2_r <= RING_LOG2_W'(RING_LOG2_MAX));

  a_ctrl_pulses :
  assert property (@(posedge clk) disable iff (!rst_n) abort_r |=> !abort_r);
`endif

endmodule
