// Functional coverage of the layers, errors, aborts and AXI traffic seen at the ports of bz_top.
`ifdef BZ_COVERAGE
`include "bz_tb_axi.svh"

/* verilator lint_off UNUSEDSIGNAL */
// Each sample argument of a covergroup is also made a member, which warns.
/* verilator lint_off VARHIDDEN */
// Descriptor slots and read queues are updated in place within a cycle.
/* verilator lint_off BLKSEQ */

module bz_tb_top_cov
  import bz_pkg::*;
  import bz_desc_pkg::*;
  import bz_csr_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    `BZ_TB_AXI_INPUTS,
    input logic                   psel,
    input logic                   penable,
    input logic                   pwrite,
    input logic [ APB_ADDR_W-1:0] paddr,
    input logic [ APB_DATA_W-1:0] pwdata,
    input logic [ APB_STRB_W-1:0] pstrb,
    input logic [            2:0] pprot,
    input logic [ APB_DATA_W-1:0] prdata,
    input logic                   pready,
    input logic                   pslverr,
    input logic                   irq
);

  typedef enum int {
    LAYER_CONV,
    LAYER_POINTWISE,
    LAYER_DEPTHWISE,
    LAYER_FC,
    LAYER_BATCHED
  } layer_kind_e;

  typedef enum int {
    KERNEL_1,
    KERNEL_2_3,
    KERNEL_4_7,
    KERNEL_8_11
  } kernel_class_e;

  typedef enum int {
    PAD_NONE,
    PAD_BELOW_STRIDE,
    PAD_AT_OR_ABOVE_STRIDE
  } pad_class_e;

  typedef enum int {
    ACT_NONE,
    ACT_RELU,
    ACT_RELU6,
    ACT_CLIP
  } activation_e;

  typedef enum int {
    ACCESS_DESCRIPTOR,
    ACCESS_WEIGHT,
    ACCESS_IFMAP,
    ACCESS_PARAMETER,
    ACCESS_RESIDUAL,
    ACCESS_OUTPUT,
    ACCESS_RECORD
  } access_e;

  typedef enum int {
    PHASE_FETCH,
    PHASE_LOAD,
    PHASE_COMPUTE,
    PHASE_STORE,
    PHASE_RECORD,
    PHASE_IDLE
  } bus_phase_e;

  typedef enum int {
    CHANNEL_AW,
    CHANNEL_W,
    CHANNEL_B,
    CHANNEL_AR,
    CHANNEL_R
  } channel_e;

  // COVERGROUPS
  covergroup cg_conv with function sample (
      bit w4, int stride, kernel_class_e kernel, pad_class_e pad
  );
    cp_weight: coverpoint w4 {bins int8 = {0}; bins w4 = {1};}
    cp_stride: coverpoint stride {bins u1 = {1}; bins u2 = {2}; bins u3 = {3}; bins u4 = {4};}
    cp_kernel: coverpoint kernel {
      bins k2_3 = {KERNEL_2_3}; bins k4_7 = {KERNEL_4_7}; bins k8_11 = {KERNEL_8_11};
    }
    cp_pad: coverpoint pad {
      bins none = {PAD_NONE};
      bins below = {PAD_BELOW_STRIDE};
      bins above = {PAD_AT_OR_ABOVE_STRIDE};
    }
    x_layer: cross cp_weight, cp_stride, cp_kernel, cp_pad;
  endgroup

  covergroup cg_pointwise with function sample (bit w4, int stride);
    cp_weight: coverpoint w4 {bins int8 = {0}; bins w4 = {1};}
    cp_stride: coverpoint stride {bins u1 = {1}; bins u2 = {2}; bins u3 = {3}; bins u4 = {4};}
    x_layer: cross cp_weight, cp_stride;
  endgroup

  covergroup cg_depthwise with function sample (int stride, kernel_class_e kernel, pad_class_e pad);
    cp_stride: coverpoint stride {bins u1 = {1}; bins u2 = {2}; bins u3 = {3}; bins u4 = {4};}
    cp_kernel: coverpoint kernel {
      bins k1 = {KERNEL_1};
      bins k2_3 = {KERNEL_2_3};
      bins k4_7 = {KERNEL_4_7};
      bins k8_11 = {KERNEL_8_11};
    }
    cp_pad: coverpoint pad {
      bins none = {PAD_NONE};
      bins below = {PAD_BELOW_STRIDE};
      bins above = {PAD_AT_OR_ABOVE_STRIDE};
    }
    x_layer: cross cp_stride, cp_kernel, cp_pad;
  endgroup

  covergroup cg_fc with function sample (bit w4, bit batched);
    cp_weight: coverpoint w4 {bins int8 = {0}; bins w4 = {1};}
    cp_batched: coverpoint batched {bins single = {0}; bins batched = {1};}
    x_layer: cross cp_weight, cp_batched;
  endgroup

  covergroup cg_pool with function sample (bit average, int window, int stride);
    cp_kind: coverpoint average {bins max = {0}; bins average = {1};}
    cp_window: coverpoint window {bins w2 = {2}; bins w3 = {3};}
    cp_stride: coverpoint stride {bins p1 = {1}; bins p2 = {2};}
    x_pool: cross cp_kind, cp_window, cp_stride;
  endgroup

  // Errors by whether other tensor writes were outstanding at the first
  // error response of the failing burst
  covergroup cg_error with function sample (
      access_e access, logic [AXI_RESP_W-1:0] resp, bit writes_busy
  );
    cp_access: coverpoint access {
      bins descriptor = {ACCESS_DESCRIPTOR};
      bins weight = {ACCESS_WEIGHT};
      bins ifmap = {ACCESS_IFMAP};
      bins param = {ACCESS_PARAMETER};
      bins residual = {ACCESS_RESIDUAL};
      bins ofmap = {ACCESS_OUTPUT};
      bins record = {ACCESS_RECORD};
    }
    cp_resp: coverpoint resp {bins slverr = {2'b10}; bins decerr = {2'b11};}
    cp_writes: coverpoint writes_busy {bins none = {0}; bins busy = {1};}
    x_error: cross cp_access, cp_resp, cp_writes;
  endgroup

  // Abort by the bus phase at the ABORT write, and reset by the phase when
  // rst_n fell. The APB point counts an access other than the ABORT write.
  covergroup cg_stop with function sample (bit reset, bus_phase_e phase, bit apb_access);
    cp_cause: coverpoint reset {bins abort = {0}; bins reset = {1};}
    cp_phase: coverpoint phase {
      bins fetch = {PHASE_FETCH};
      bins load = {PHASE_LOAD};
      bins compute = {PHASE_COMPUTE};
      bins store = {PHASE_STORE};
      bins record = {PHASE_RECORD};
      bins idle = {PHASE_IDLE};
    }
    cp_apb: coverpoint apb_access {bins quiet = {0}; bins access = {1};}
    x_phase: cross cp_cause, cp_phase;
  endgroup

  covergroup cg_illegal with function sample (int detail);
    cp_rule: coverpoint detail {
      bins opcode = {ILL_OPCODE};
      bins reserved = {ILL_RESERVED};
      bins dim = {ILL_DIM};
      bins shape = {ILL_SHAPE};
      bins fold = {ILL_FOLD};
      bins spad = {ILL_SPAD};
      bins region = {ILL_REGION};
      bins overlap = {ILL_OVERLAP};
    }
  endgroup

  // A layer whose previous layer in ring order sits at or past its own slot
  covergroup cg_ring_wrap with function sample (bit dependent, bit barrier, bit fence_between);
    cp_dependent: coverpoint dependent {bins independent = {0}; bins dependent = {1};}
    cp_barrier: coverpoint barrier {bins off = {0}; bins on = {1};}
    cp_fence: coverpoint fence_between {bins adjacent = {0}; bins fence = {1};}
    x_wrap: cross cp_dependent, cp_barrier;
  endgroup

  // Post-processing, channel counts and folding of each layer run
  covergroup cg_layer with function sample (
      layer_kind_e kind,
      bit residual,
      activation_e activation,
      bit c_partial,
      bit m_partial,
      bit vertical,
      bit horizontal,
      bit wrapped,
      bit row_tiles,
      bit width_tiles,
      bit streamed,
      bit depthwise_groups
  );
    cp_kind: coverpoint kind {
      bins conv = {LAYER_CONV};
      bins pointwise = {LAYER_POINTWISE};
      bins depthwise = {LAYER_DEPTHWISE};
      bins fc = {LAYER_FC};
      bins batched = {LAYER_BATCHED};
    }
    cp_residual: coverpoint residual {bins off = {0}; bins on = {1};}
    cp_activation: coverpoint activation {
      bins none = {ACT_NONE};
      bins relu = {ACT_RELU};
      bins relu6 = {ACT_RELU6};
      bins clip = {ACT_CLIP};
    }
    cp_c_partial: coverpoint c_partial {bins c_partial = {1};}
    cp_m_partial: coverpoint m_partial {bins m_partial = {1};}
    cp_vertical: coverpoint vertical {bins several = {1};}
    cp_horizontal: coverpoint horizontal {bins several = {1};}
    cp_wrapped: coverpoint wrapped {bins wrapped = {1};}
    cp_row_tiles: coverpoint row_tiles {bins several = {1};}
    cp_width_tiles: coverpoint width_tiles {bins several = {1};}
    cp_streamed: coverpoint streamed {bins streamed = {1};}
    cp_depthwise_groups: coverpoint depthwise_groups {bins several = {1};}
    x_residual: cross cp_kind, cp_residual;
    x_activation: cross cp_kind, cp_activation;
    x_c: cross cp_kind, cp_c_partial;
    x_m: cross cp_kind, cp_m_partial;
    x_vertical: cross cp_kind, cp_vertical;
    x_horizontal: cross cp_kind, cp_horizontal;
  endgroup

  covergroup cg_read_latency with function sample (int cycles);
    cp_latency: coverpoint cycles {
      bins l1_15 = {[1 : 15]};
      bins l16_63 = {[16 : 63]};
      bins l64_199 = {[64 : 199]};
      bins l200_499 = {[200 : 499]};
      bins l500_up = {[500 : 1_000_000]};
    }
  endgroup

  covergroup cg_backpressure with function sample (channel_e channel);
    cp_channel: coverpoint channel {
      bins aw = {CHANNEL_AW};
      bins w = {CHANNEL_W};
      bins b = {CHANNEL_B};
      bins ar = {CHANNEL_AR};
      bins r = {CHANNEL_R};
    }
  endgroup

  covergroup cg_outstanding with function sample (int reads);
    cp_reads: coverpoint reads {
      bins r1_15 = {[1 : 15]}; bins r16_31 = {[16 : 31]}; bins r32 = {AXI_MAX_READS};
    }
  endgroup

  cg_conv conv_cg = new;
  cg_pointwise pointwise_cg = new;
  cg_depthwise depthwise_cg = new;
  cg_fc fc_cg = new;
  cg_pool pool_cg = new;
  cg_layer layer_cg = new;
  cg_error error_cg = new;
  cg_stop stop_cg = new;
  cg_illegal illegal_cg = new;
  cg_ring_wrap ring_wrap_cg = new;
  cg_read_latency read_latency_cg = new;
  cg_backpressure backpressure_cg = new;
  cg_outstanding outstanding_cg = new;

  // CLASSIFICATION
  function automatic kernel_class_e kernel_class(int size);
    if (size <= 1) return KERNEL_1;
    if (size <= 3) return KERNEL_2_3;
    if (size <= 7) return KERNEL_4_7;
    return KERNEL_8_11;
  endfunction

  function automatic pad_class_e pad_class(bz_desc_t desc);
    int pad;
    pad = int'(desc.pad_top);
    if (int'(desc.pad_bottom) > pad) pad = int'(desc.pad_bottom);
    if (int'(desc.pad_left) > pad) pad = int'(desc.pad_left);
    if (int'(desc.pad_right) > pad) pad = int'(desc.pad_right);
    if (pad == 0) return PAD_NONE;
    if (pad < int'(desc.u)) return PAD_BELOW_STRIDE;
    return PAD_AT_OR_ABOVE_STRIDE;
  endfunction

  // ReLU6 is taken as a clamp to [0, 96], the scale of the interface note.
  function automatic activation_e activation(bz_desc_t desc);
    logic signed [7:0] low;
    logic signed [7:0] high;
    low  = desc.clamp_lo;
    high = desc.clamp_hi;
    if (low == -8'sd128 && high == 8'sd127) return ACT_NONE;
    if (low == 8'sd0 && high == 8'sd127) return ACT_RELU;
    if (low == 8'sd0 && high == 8'sd96) return ACT_RELU6;
    return ACT_CLIP;
  endfunction

  function automatic layer_kind_e layer_kind(bz_desc_t desc);
    if (desc.opcode == OP_DWCONV) return LAYER_DEPTHWISE;
    if (desc.opcode == OP_FC) return desc.b1 != '0 ? LAYER_BATCHED : LAYER_FC;
    if (desc.r == 4'd1 && desc.s == 4'd1) return LAYER_POINTWISE;
    return LAYER_CONV;
  endfunction

  // FOLDING
  // Pass and tile counts follow "Mapping and passes" of the interface note.
  // Jobs and wraps are taken from the first output-row tile.
  task automatic sample_layer_shape(bz_desc_t desc, layer_kind_e kind);
    int c4;
    int m4;
    int channel_blocks;
    int pairs;
    int tile_rows;
    int total_rows;
    int jobs;
    bit fc;
    bit depthwise;
    bit wraps;
    bit row_tiles;
    bit width_tiles;
    fc = desc.opcode == OP_FC;
    depthwise = desc.opcode == OP_DWCONV;
    c4 = bz_tb_top_pkg::ceil_div(int'(desc.c), 4);
    m4 = bz_tb_top_pkg::ceil_div(int'(desc.m), 4);
    channel_blocks = depthwise ? m4 : bz_tb_top_pkg::ceil_div(m4, int'(desc.p4));
    pairs = depthwise ? int'(desc.r) : c4 / int'(desc.ce) * int'(desc.r);
    total_rows = int'(desc.e);
    tile_rows = int'(desc.tile_h) < total_rows ? int'(desc.tile_h) : total_rows;
    if (desc.flags.pool) begin
      total_rows = (int'(desc.e) + 2 * int'(desc.pool_pad) - int'(desc.pool_window))
          / int'(desc.pool_stride) + 1;
      tile_rows = (int'(desc.tile_h) - 1) * int'(desc.pool_stride) + int'(desc.pool_window)
          - int'(desc.pool_pad);
      if (tile_rows > int'(desc.e)) tile_rows = int'(desc.e);
    end
    if (fc) tile_rows = 1;
    jobs = tile_rows * channel_blocks;

    // A pass wraps when a channel block ends inside it
    wraps = channel_blocks > 1 && tile_rows % int'(desc.cols) != 0;
    row_tiles = !fc && int'(desc.tile_h) < total_rows;
    width_tiles = fc && int'(desc.tile_w) < int'(desc.n);
    layer_cg.sample(kind, desc.flags.residual, activation(desc), desc.c[1:0] != 2'd0,
                    desc.m[1:0] != 2'd0, pairs > int'(desc.rows), jobs > int'(desc.cols),
                    wraps && !fc && !depthwise, row_tiles, width_tiles, desc.flags.wstream,
                    wraps && depthwise);
  endtask

  function automatic logic [AXI_ADDR_W-1:0] base_address(logic [7:0] high, logic [31:0] low);
    return {high, low};
  endfunction

  // A tensor error is put in the region whose base is the highest one at or
  // below the error address.
  function automatic access_e tensor_access(bz_desc_t desc, logic [AXI_ADDR_W-1:0] address);
    logic [AXI_ADDR_W-1:0] bases[5];
    access_e kinds[5];
    access_e best;
    logic [AXI_ADDR_W-1:0] best_base;
    bases = '{
        base_address(desc.weight_addr_hi, desc.weight_addr_lo),
        base_address(desc.ifmap_addr_hi, desc.ifmap_addr_lo),
        base_address(desc.param_addr_hi, desc.param_addr_lo),
        base_address(desc.resid_addr_hi, desc.resid_addr_lo),
        base_address(desc.out_addr_hi, desc.out_addr_lo)
    };
    kinds = '{ACCESS_WEIGHT, ACCESS_IFMAP, ACCESS_PARAMETER, ACCESS_RESIDUAL, ACCESS_OUTPUT};
    best = ACCESS_IFMAP;
    best_base = '0;
    for (int i = 0; i < 5; i++) begin
      if (bases[i] <= address && bases[i] >= best_base) begin
        if (i != 3 || desc.flags.residual) begin
          best = kinds[i];
          best_base = bases[i];
        end
      end
    end
    return best;
  endfunction

  // TRACKING STATE
  // Layers fetched and not yet recorded, by slot address. A record that is
  // not OK drops them all, because the engine drops what it fetched after a
  // failing descriptor and fetches it again after RESUME.
  bit pending_slots[logic [AXI_ADDR_W-1:0]];

  // Ring order of the layers recorded OK
  bz_desc_t previous_layer;
  int previous_layer_index;
  bit previous_layer_valid;
  bit fence_since_previous;

  // Writes outstanding at the first error response, by burst address
  bit read_error_writes_busy[logic [AXI_ADDR_W-1:0]];
  bit write_error_writes_busy[logic [AXI_ADDR_W-1:0]];
  int unmatched_errors;

  // Transfers in flight
  int reads_in_flight;
  int record_writes_in_flight;
  int tensor_writes_in_flight;
  int desc_reads_in_flight;
  logic rst_n_r;

  task automatic forget_ring();
    pending_slots.delete();
    previous_layer_valid = 1'b0;
    fence_since_previous = 1'b0;
  endtask

  // REGISTER SNOOP
  logic [AXI_ADDR_W-1:0] ring_base;
  logic [AXI_ADDR_W-1:0] record_base;
  logic [4:0] ring_log2;
  logic apb_write;
  logic abort_write;

  assign apb_write   = psel && penable && pready && pwrite && !pslverr;
  assign abort_write = apb_write && paddr == REG_CTRL && pwdata[CTRL_ABORT];

  always @(posedge clk) begin
    if (apb_write) begin
      case (paddr)
        REG_RING_BASE_LO: begin
          ring_base[31:0] <= pwdata;
          forget_ring();
        end
        REG_RING_BASE_HI: ring_base[AXI_ADDR_W-1:32] <= pwdata[AXI_ADDR_W-33:0];
        REG_REC_BASE_LO: record_base[31:0] <= pwdata;
        REG_REC_BASE_HI: record_base[AXI_ADDR_W-1:32] <= pwdata[AXI_ADDR_W-33:0];
        REG_RING_SIZE: ring_log2 <= pwdata[4:0];
        default: ;
      endcase
    end
  end

  function automatic logic is_record_address(logic [AXI_ADDR_W-1:0] address);
    return address >= record_base
        && address < record_base + (AXI_ADDR_W'(RECORD_BYTES) << ring_log2);
  endfunction

  // DESCRIPTORS
  // Every descriptor fetch burst is split into 128-byte slots by address, and
  // a slot is kept by its address once all four beats came back OKAY.
  bz_desc_t descriptors[logic [AXI_ADDR_W-1:0]];
  logic [AXI_ADDR_W-1:0] desc_bursts[$];
  logic [AXI_ADDR_W-1:0] desc_beat_address;
  logic [DESC_W-1:0] desc_bits;
  logic desc_ok;
  logic desc_in_burst;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_bursts.delete();
      desc_in_burst <= 1'b0;
    end else begin
      if (arvalid && arready && arid == AXI_ID_DESC) desc_bursts.push_back(araddr);
      if (rvalid && rready && rid == AXI_ID_DESC) begin
        logic [AXI_ADDR_W-1:0] address;
        logic [1:0] beat;
        address = desc_in_burst ? desc_beat_address : desc_bursts[0];
        beat = address[6:5];
        desc_bits[beat*AXI_DATA_W+:AXI_DATA_W] = rdata;
        desc_ok = (beat == 2'd0 || desc_ok) && rresp == 2'b00;
        if (beat == 2'(DESC_BEATS - 1) && desc_ok) begin
          bz_desc_t desc;
          desc = bz_desc_t'(desc_bits);
          descriptors[{address[AXI_ADDR_W-1:7], 7'd0}] = desc;
          if (desc.opcode inside {OP_CONV, OP_DWCONV, OP_FC})
            pending_slots[{address[AXI_ADDR_W-1:7], 7'd0}] = 1'b1;
        end
        if (rresp[1]) error_cg.sample(ACCESS_DESCRIPTOR, rresp, tensor_writes_in_flight != 0);
        desc_beat_address <= address + AXI_ADDR_W'(AXI_DATA_W / 8);
        desc_in_burst <= !rlast;
        if (rlast) void'(desc_bursts.pop_front());
      end
    end
  end

  // RECORDS
  // A record write is one beat at the record ring. Its index names the
  // descriptor slot, and an OK record counts the layer as run.
  logic [AXI_ADDR_W-1:0] b_addresses[$];
  int layers_sampled;
  int records_sampled;
  int record_bursts;

  task automatic sample_layer(bz_desc_t desc);
    layer_kind_e kind;
    int size;
    kind = layer_kind(desc);
    size = int'(desc.r) > int'(desc.s) ? int'(desc.r) : int'(desc.s);
    case (kind)
      LAYER_CONV: conv_cg.sample(desc.flags.w4, int'(desc.u), kernel_class(size), pad_class(desc));
      LAYER_POINTWISE: pointwise_cg.sample(desc.flags.w4, int'(desc.u));
      LAYER_DEPTHWISE: depthwise_cg.sample(int'(desc.u), kernel_class(size), pad_class(desc));
      default: fc_cg.sample(desc.flags.w4, kind == LAYER_BATCHED);
    endcase
    if (desc.flags.pool)
      pool_cg.sample(desc.pool_avg, int'(desc.pool_window), int'(desc.pool_stride));
    sample_layer_shape(desc, kind);
    layers_sampled++;
  endtask

  function automatic bit reads_output(bz_desc_t desc, bz_desc_t producer);
    logic [AXI_ADDR_W-1:0] output_base;
    output_base = base_address(producer.out_addr_hi, producer.out_addr_lo);
    if (base_address(desc.ifmap_addr_hi, desc.ifmap_addr_lo) == output_base) return 1'b1;
    if (!desc.flags.residual) return 1'b0;
    return base_address(desc.resid_addr_hi, desc.resid_addr_lo) == output_base;
  endfunction

  task automatic sample_ring_order(bz_desc_t desc, int index);
    if (desc.opcode == OP_FENCE) begin
      fence_since_previous = 1'b1;
      return;
    end
    if (previous_layer_valid && previous_layer_index >= index)
      ring_wrap_cg.sample(reads_output(desc, previous_layer), desc.flags.barrier,
                          fence_since_previous);
    previous_layer = desc;
    previous_layer_index = index;
    previous_layer_valid = 1'b1;
    fence_since_previous = 1'b0;
  endtask

  task automatic sample_tensor_error(bz_desc_t desc, bz_record_t record);
    logic [AXI_ADDR_W-1:0] address;
    access_e access;
    address = {record.err_addr_hi, record.err_addr_lo};
    access  = tensor_access(desc, address);
    if (record.status == ST_READ_ERROR && read_error_writes_busy.exists(address)) begin
      error_cg.sample(access, record.resp, read_error_writes_busy[address]);
    end else if (record.status == ST_WRITE_ERROR && write_error_writes_busy.exists(address)) begin
      error_cg.sample(access, record.resp, write_error_writes_busy[address]);
    end else begin
      $display("coverage monitor: error record at %h matches no error response", address);
      unmatched_errors++;
    end
  endtask

  // A record of a slot that was never fetched means that a W burst was
  // paired with the wrong address, so it fails the run.
  task automatic sample_record(bz_record_t record);
    logic [AXI_ADDR_W-1:0] slot;
    int index;
    records_sampled++;
    index = int'(AXI_ADDR_W'(record.index) & ((AXI_ADDR_W'(1) << ring_log2) - 1));
    slot  = ring_base + (AXI_ADDR_W'(index) << 7);
    if (!descriptors.exists(slot)) begin
      $display("FAIL coverage monitor: record of slot %h, which was never fetched", slot);
      return;
    end
    pending_slots.delete(slot);
    if (record.status != ST_OK) forget_ring();
    case (record.status)
      ST_OK: begin
        if (descriptors[slot].opcode != OP_FENCE) sample_layer(descriptors[slot]);
        sample_ring_order(descriptors[slot], index);
      end
      ST_ILLEGAL: illegal_cg.sample(int'(record.detail));
      ST_READ_ERROR, ST_WRITE_ERROR: sample_tensor_error(descriptors[slot], record);
      default: ;
    endcase
  endtask

  // WRITE PAIRING
  // Every write uses one ID, so the n-th W burst belongs to the n-th AW. W
  // data may lead its address, so whichever side comes first waits in its
  // own queue. An AW is taken before a W beat of the same cycle.
  logic [AXI_ADDR_W-1:0] addresses_waiting[$];
  logic [RECORD_W-1:0] first_beats_waiting[$];
  logic w_in_burst;

  task automatic pair_burst(logic [AXI_ADDR_W-1:0] address, logic [RECORD_W-1:0] first_beat);
    if (is_record_address(address)) sample_record(bz_record_t'(first_beat));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      addresses_waiting.delete();
      first_beats_waiting.delete();
      b_addresses.delete();
      w_in_burst <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        b_addresses.push_back(awaddr);
        if (is_record_address(awaddr)) record_bursts++;
        if (first_beats_waiting.size() != 0) pair_burst(awaddr, first_beats_waiting.pop_front());
        else addresses_waiting.push_back(awaddr);
      end
      if (wvalid && wready) begin
        if (!w_in_burst) begin
          if (addresses_waiting.size() != 0)
            pair_burst(addresses_waiting.pop_front(), wdata[RECORD_W-1:0]);
          else first_beats_waiting.push_back(wdata[RECORD_W-1:0]);
        end
        w_in_burst <= !wlast;
      end
      if (bvalid && bready && b_addresses.size() != 0) begin
        if (bresp[1] && is_record_address(b_addresses[0]))
          error_cg.sample(ACCESS_RECORD, bresp, tensor_writes_in_flight != 0);
        if (bresp[1] && !is_record_address(b_addresses[0]))
          write_error_writes_busy[b_addresses[0]] = tensor_writes_in_flight > 1;
        void'(b_addresses.pop_front());
      end
    end
  end

  // The report compares this line with the layer count that a test prints.
  final begin
    $display("coverage monitor: %0d layers sampled, %0d records of %0d record bursts",
             layers_sampled, records_sampled, record_bursts);
    $display("coverage monitor: %0d error records without an error response", unmatched_errors);
  end

  // BUS PHASE
  // Abort and reset are put in the phase of the oldest kind of transfer
  // outstanding, in the order record, store, load, fetch. With nothing
  // outstanding a layer that was fetched and not recorded counts as compute.
  // Compute and psum drain move nothing on the bus, so they share that bin.
  function automatic bus_phase_e bus_phase();
    if (record_writes_in_flight != 0) return PHASE_RECORD;
    if (tensor_writes_in_flight != 0) return PHASE_STORE;
    if (reads_in_flight > desc_reads_in_flight) return PHASE_LOAD;
    if (desc_reads_in_flight != 0) return PHASE_FETCH;
    if (pending_slots.size() != 0) return PHASE_COMPUTE;
    return PHASE_IDLE;
  endfunction

  // The burst kinds are kept here and not taken from b_addresses, which the
  // pairing block pops in the same time step.
  bit write_is_record[$];
  int record_delta;
  int tensor_delta;

  always @(posedge clk) begin
    rst_n_r <= rst_n;
    if (!rst_n) begin
      if (rst_n_r) stop_cg.sample(1'b1, bus_phase(), psel);
      forget_ring();
      write_is_record.delete();
      reads_in_flight <= 0;
      desc_reads_in_flight <= 0;
      record_writes_in_flight <= 0;
      tensor_writes_in_flight <= 0;
    end else begin
      reads_in_flight <= reads_in_flight + int'(arvalid && arready)
          - int'(rvalid && rready && rlast);
      desc_reads_in_flight <= desc_reads_in_flight + int'(arvalid && arready && arid == AXI_ID_DESC)
          - int'(rvalid && rready && rlast && rid == AXI_ID_DESC);
      record_delta = 0;
      tensor_delta = 0;
      if (bvalid && bready && write_is_record.size() != 0) begin
        if (write_is_record.pop_front()) record_delta--;
        else tensor_delta--;
      end
      if (awvalid && awready) begin
        write_is_record.push_back(is_record_address(awaddr));
        if (is_record_address(awaddr)) record_delta++;
        else tensor_delta++;
      end
      record_writes_in_flight <= record_writes_in_flight + record_delta;
      tensor_writes_in_flight <= tensor_writes_in_flight + tensor_delta;
      if (abort_write) begin
        stop_cg.sample(1'b0, bus_phase(), 1'b0);
        forget_ring();
      end
      if (arvalid && arready) outstanding_cg.sample(reads_in_flight + 1);
    end
  end

  // AXI TRAFFIC
  // Reads of one ID return in order, so each ID keeps a queue of request cycles.
  longint unsigned cycle;
  longint unsigned read_starts[2 ** AXI_ID_W][$];
  logic [AXI_ADDR_W-1:0] read_addresses[2 ** AXI_ID_W][$];
  logic read_in_burst[2 ** AXI_ID_W];
  logic read_error_seen[2 ** AXI_ID_W];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int id = 0; id < 2 ** AXI_ID_W; id++) begin
        read_starts[id].delete();
        read_addresses[id].delete();
        read_in_burst[id]   = 1'b0;
        read_error_seen[id] = 1'b0;
      end
    end else begin
      if (arvalid && arready) begin
        read_starts[arid].push_back(cycle);
        read_addresses[arid].push_back(araddr);
      end
      if (rvalid && rready && read_starts[rid].size() != 0) begin
        if (!read_in_burst[rid]) read_latency_cg.sample(int'(cycle - read_starts[rid][0]));
        if (rresp[1] && rid != AXI_ID_DESC && !read_error_seen[rid])
          read_error_writes_busy[read_addresses[rid][0]] = tensor_writes_in_flight != 0;
        read_error_seen[rid] = !rlast && (read_error_seen[rid] || rresp[1]);
        read_in_burst[rid]   = !rlast;
        if (rlast) begin
          void'(read_starts[rid].pop_front());
          void'(read_addresses[rid].pop_front());
        end
      end
      if (awvalid && !awready) backpressure_cg.sample(CHANNEL_AW);
      if (wvalid && !wready) backpressure_cg.sample(CHANNEL_W);
      if (bvalid && !bready) backpressure_cg.sample(CHANNEL_B);
      if (arvalid && !arready) backpressure_cg.sample(CHANNEL_AR);
      if (rvalid && !rready) backpressure_cg.sample(CHANNEL_R);
    end
  end

  initial begin
    cycle = 0;
    layers_sampled = 0;
    records_sampled = 0;
    record_bursts = 0;
    unmatched_errors = 0;
    previous_layer_valid = 1'b0;
    fence_since_previous = 1'b0;
  end

  // PORT TOGGLES
  // Each port bit has a rise and a fall cover point out of reset.
  `define BZ_TOGGLE(SIGNAL) \
  logic [$bits(SIGNAL)-1:0] SIGNAL``_v; \
  logic [$bits(SIGNAL)-1:0] SIGNAL``_q; \
  assign SIGNAL``_v = SIGNAL; \
  always @(posedge clk) SIGNAL``_q <= SIGNAL``_v; \
  for (genvar i = 0; i < $bits(SIGNAL); i++) begin : g_toggle_``SIGNAL \
    rise : cover property (@(posedge clk) rst_n && SIGNAL``_v[i] && !SIGNAL``_q[i]); \
    fall : cover property (@(posedge clk) rst_n && !SIGNAL``_v[i] && SIGNAL``_q[i]); \
  end

  `BZ_TOGGLE(awid)
  `BZ_TOGGLE(awaddr)
  `BZ_TOGGLE(awlen)
  `BZ_TOGGLE(awsize)
  `BZ_TOGGLE(awburst)
  `BZ_TOGGLE(awlock)
  `BZ_TOGGLE(awcache)
  `BZ_TOGGLE(awprot)
  `BZ_TOGGLE(awqos)
  `BZ_TOGGLE(awvalid)
  `BZ_TOGGLE(awready)
  `BZ_TOGGLE(wdata)
  `BZ_TOGGLE(wstrb)
  `BZ_TOGGLE(wlast)
  `BZ_TOGGLE(wvalid)
  `BZ_TOGGLE(wready)
  `BZ_TOGGLE(bid)
  `BZ_TOGGLE(bresp)
  `BZ_TOGGLE(bvalid)
  `BZ_TOGGLE(bready)
  `BZ_TOGGLE(arid)
  `BZ_TOGGLE(araddr)
  `BZ_TOGGLE(arlen)
  `BZ_TOGGLE(arsize)
  `BZ_TOGGLE(arburst)
  `BZ_TOGGLE(arlock)
  `BZ_TOGGLE(arcache)
  `BZ_TOGGLE(arprot)
  `BZ_TOGGLE(arqos)
  `BZ_TOGGLE(arvalid)
  `BZ_TOGGLE(arready)
  `BZ_TOGGLE(rid)
  `BZ_TOGGLE(rdata)
  `BZ_TOGGLE(rresp)
  `BZ_TOGGLE(rlast)
  `BZ_TOGGLE(rvalid)
  `BZ_TOGGLE(rready)
  `BZ_TOGGLE(psel)
  `BZ_TOGGLE(penable)
  `BZ_TOGGLE(pwrite)
  `BZ_TOGGLE(paddr)
  `BZ_TOGGLE(pwdata)
  `BZ_TOGGLE(pstrb)
  `BZ_TOGGLE(pprot)
  `BZ_TOGGLE(prdata)
  `BZ_TOGGLE(pready)
  `BZ_TOGGLE(pslverr)
  `BZ_TOGGLE(irq)
  `undef BZ_TOGGLE

endmodule

bind tb_bz_top bz_tb_top_cov cov (.*);

`endif
