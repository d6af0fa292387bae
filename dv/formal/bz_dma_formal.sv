// Formal harness of the DMA beat tracking between AXI and the GLB ports.
module bz_dma_formal
  import bz_pkg::*;
  import bz_dma_pkg::*;
  import bz_desc_pkg::*;
  import bz_glb_pkg::*;
  import bz_csr_pkg::*;
#(
    parameter  int LOADS       = 2,   // load commands of a run
    parameter  int STORES      = 2,   // store commands of a run
    parameter  int DESCS       = 1,   // descriptor fetches of a run
    parameter  int FREE_CYCLES = 4,   // cycles in which the environment may flush and start
    parameter  int FLUSH_WAIT  = 8,   // cycles from an error report to its flush, at most
    parameter  int STALLS      = 8,   // held cycles of a run, at most
    parameter  int STALL_UNTIL = 64,  // first cycle in which nothing is held
    parameter  int DONE_BY     = 40,  // cycle by which every run has ended
    localparam int PAGE_BEAT_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic i_flush,

    input logic      i_axi_awready,
    input logic      i_axi_wready,
    input axi_resp_e i_axi_bresp,
    input logic      i_axi_bvalid,
    input logic      i_axi_arready,
    input logic      i_axi_rid_tensor,  // else the descriptor ID
    input logic      i_axi_rmark,       // bit 0 of the beat, the rest is zero
    input axi_resp_e i_axi_rresp,
    input logic      i_axi_rvalid,

    input logic                  i_desc_req_valid,
    input logic [AXI_ADDR_W-1:0] i_desc_req_addr,

    input logic                        i_load_valid,
    input logic                        i_load_long,    // two beats, else one
    input logic      [PAGE_BEAT_W-1:0] i_load_beat,    // first beat in the 4 KiB page
    input glb_addr_t                   i_load_glb,
    input logic                        i_store_valid,
    input logic                        i_store_long,
    input logic      [PAGE_BEAT_W-1:0] i_store_beat,
    input glb_addr_t                   i_store_glb,

    input logic i_glb_load_ready,
    input logic i_glb_store_ready,
    input logic i_glb_store_rvalid,
    input logic i_glb_store_rmark,

    input logic i_pick_beat,
    input logic i_pick_word
);

  // Smallest size at which transfers collide: two tensor reads and two
  // writes in flight, and a read buffer of the least legal depth
  localparam int MAX_READS = 2;
  localparam int RBUF_DEPTH = 16;
  localparam int MAX_WRITES = 2;

  localparam int BURSTS = MAX_READS + 2;  // two descriptor fetches besides
  localparam int BURST_IDX_W = $clog2(BURSTS);
  localparam int CYCLE_W = $clog2(DONE_BY + 2);
  localparam int RUN_W = 2;
  localparam int OPEN_W = 4;
  localparam int BEAT_IDX_W = 4;
  localparam int GLB_READS_W = 4;
  localparam int FLUSH_WAIT_W = $clog2(FLUSH_WAIT + 1);
  localparam int STALL_W = $clog2(STALLS + 1);

  // DESIGN
  bz_dma_cmd_t                     load_cmd;
  bz_dma_cmd_t                     store_cmd;
  logic          [   AXI_ID_W-1:0] axi_awid;
  logic          [ AXI_ADDR_W-1:0] axi_awaddr;
  logic          [  AXI_LEN_W-1:0] axi_awlen;
  logic          [ AXI_SIZE_W-1:0] axi_awsize;
  logic          [AXI_BURST_W-1:0] axi_awburst;
  logic                            axi_awlock;
  logic          [            3:0] axi_awcache;
  logic          [            2:0] axi_awprot;
  logic          [            3:0] axi_awqos;
  logic                            axi_awvalid;
  glb_word_t                       axi_wdata;
  logic          [ AXI_STRB_W-1:0] axi_wstrb;
  logic                            axi_wlast;
  logic                            axi_wvalid;
  logic                            axi_bready;
  logic          [   AXI_ID_W-1:0] axi_arid;
  logic          [ AXI_ADDR_W-1:0] axi_araddr;
  logic          [  AXI_LEN_W-1:0] axi_arlen;
  logic          [ AXI_SIZE_W-1:0] axi_arsize;
  logic          [AXI_BURST_W-1:0] axi_arburst;
  logic                            axi_arlock;
  logic          [            3:0] axi_arcache;
  logic          [            2:0] axi_arprot;
  logic          [            3:0] axi_arqos;
  logic                            axi_arvalid;
  logic                            axi_rready;
  logic          [   AXI_ID_W-1:0] axi_rid;
  logic                            axi_rlast;
  logic                            desc_req_ready;
  logic                            desc_valid;
  bz_desc_t                        desc_data;
  axi_resp_e                       desc_resp;
  logic                            rec_ready;
  logic                            rec_done;
  axi_resp_e                       rec_resp;
  logic                            load_ready;
  logic                            load_done;
  logic                            load_part;
  logic                            store_ready;
  logic                            store_read_done;
  logic                            store_done;
  logic                            layer_wr_done;
  layer_tag_t                      layer_wr_done_tag;
  logic                            err_valid;
  bz_dma_err_t                     err;
  logic                            glb_load_valid;
  bz_glb_req_t                     glb_load_req;
  logic                            glb_store_valid;
  bz_glb_req_t                     glb_store_req;
  logic                            idle;
  bz_count_inc_t                   count;

  // Data words are zero but for their mark bit. No unit looks into tensor
  // data to move it, and tying the rest off lets the data paths fold away.
  glb_word_t                       axi_rdata;
  glb_word_t                       glb_store_rdata;

  // Commands of a kind that the run has none of are tied off, so that the
  // idle engine folds away instead of being unrolled in every frame.
  logic                            desc_req_valid;
  logic                            load_valid;
  logic                            store_valid;

  assign desc_req_valid  = DESCS > 0 && i_desc_req_valid;
  assign load_valid      = LOADS > 0 && i_load_valid;
  assign store_valid     = STORES > 0 && i_store_valid;
  assign axi_rid         = i_axi_rid_tensor ? AXI_ID_TENSOR : AXI_ID_DESC;
  assign axi_rdata       = {{(AXI_DATA_W - 1) {1'b0}}, i_axi_rmark};
  assign glb_store_rdata = {{(GLB_WORD_W - 1) {1'b0}}, i_glb_store_rmark};

  bz_dma #(
      .MAX_READS (MAX_READS),
      .RBUF_DEPTH(RBUF_DEPTH),
      .MAX_WRITES(MAX_WRITES)
  ) u_dma (
      .clk                (clk),
      .rst_n              (rst_n),
      .o_axi_awid         (axi_awid),
      .o_axi_awaddr       (axi_awaddr),
      .o_axi_awlen        (axi_awlen),
      .o_axi_awsize       (axi_awsize),
      .o_axi_awburst      (axi_awburst),
      .o_axi_awlock       (axi_awlock),
      .o_axi_awcache      (axi_awcache),
      .o_axi_awprot       (axi_awprot),
      .o_axi_awqos        (axi_awqos),
      .o_axi_awvalid      (axi_awvalid),
      .i_axi_awready      (i_axi_awready),
      .o_axi_wdata        (axi_wdata),
      .o_axi_wstrb        (axi_wstrb),
      .o_axi_wlast        (axi_wlast),
      .o_axi_wvalid       (axi_wvalid),
      .i_axi_wready       (i_axi_wready),
      .i_axi_bid          (AXI_ID_WRITE),
      .i_axi_bresp        (i_axi_bresp),
      .i_axi_bvalid       (i_axi_bvalid),
      .o_axi_bready       (axi_bready),
      .o_axi_arid         (axi_arid),
      .o_axi_araddr       (axi_araddr),
      .o_axi_arlen        (axi_arlen),
      .o_axi_arsize       (axi_arsize),
      .o_axi_arburst      (axi_arburst),
      .o_axi_arlock       (axi_arlock),
      .o_axi_arcache      (axi_arcache),
      .o_axi_arprot       (axi_arprot),
      .o_axi_arqos        (axi_arqos),
      .o_axi_arvalid      (axi_arvalid),
      .i_axi_arready      (i_axi_arready),
      .i_axi_rid          (axi_rid),
      .i_axi_rdata        (axi_rdata),
      .i_axi_rresp        (i_axi_rresp),
      .i_axi_rlast        (axi_rlast),
      .i_axi_rvalid       (i_axi_rvalid),
      .o_axi_rready       (axi_rready),
      .i_desc_req_valid   (desc_req_valid),
      .o_desc_req_ready   (desc_req_ready),
      .i_desc_req_addr    (i_desc_req_addr),
      .o_desc_valid       (desc_valid),
      .o_desc_data        (desc_data),
      .o_desc_resp        (desc_resp),
      .i_rec_valid        (1'b0),
      .o_rec_ready        (rec_ready),
      .i_rec_addr         ('0),
      .i_rec_data         ('0),
      .o_rec_done         (rec_done),
      .o_rec_resp         (rec_resp),
      .i_load_valid       (load_valid),
      .o_load_ready       (load_ready),
      .i_load_cmd         (load_cmd),
      .o_load_done        (load_done),
      .o_load_part        (load_part),
      .i_store_valid      (store_valid),
      .o_store_ready      (store_ready),
      .i_store_cmd        (store_cmd),
      .o_store_read_done  (store_read_done),
      .o_store_done       (store_done),
      .o_layer_wr_done    (layer_wr_done),
      .o_layer_wr_done_tag(layer_wr_done_tag),
      .o_err_valid        (err_valid),
      .o_err              (err),
      .o_glb_load_valid   (glb_load_valid),
      .i_glb_load_ready   (i_glb_load_ready),
      .o_glb_load_req     (glb_load_req),
      .o_glb_store_valid  (glb_store_valid),
      .i_glb_store_ready  (i_glb_store_ready),
      .o_glb_store_req    (glb_store_req),
      .i_glb_store_rvalid (i_glb_store_rvalid),
      .i_glb_store_rdata  (glb_store_rdata),
      .i_flush            (i_flush),
      .i_abort            (1'b0),
      .o_idle             (idle),
      .o_count            (count)
  );

  logic unused_outputs;

  assign unused_outputs = ^{axi_awid, axi_awsize, axi_awburst, axi_awlock, axi_awcache, axi_awprot,
      axi_awqos, axi_arsize, axi_arburst, axi_arlock, axi_arcache, axi_arprot, axi_arqos,
      desc_valid, desc_data, desc_resp, rec_ready, rec_done, rec_resp, load_part,
      store_read_done, layer_wr_done, layer_wr_done_tag, err, count, axi_awaddr,
      axi_wdata[AXI_DATA_W-1:1], glb_load_req.we, glb_load_req.wdata[GLB_WORD_W-1:1],
      glb_store_req.we, glb_store_req.wdata};

  // SESSION
  // A run starts with one reset cycle, cycle 0, and cycle_r numbers the
  // cycles after it. The environment may flush and start commands before
  // cycle FREE_CYCLES. It may hold back any ready, R beat, write response or
  // GLB return in up to STALLS cycles before STALL_UNTIL, and afterwards
  // answers every request at once, so every run ends by cycle DONE_BY.
  // Formal runs start from this value, and a simulation starts in reset.
  // verilator lint_off PROCASSINIT
  logic started_r = 1'b0;
  // verilator lint_on PROCASSINIT
  logic [CYCLE_W-1:0] cycle_r;
  logic free;
  logic clear_n;
  logic flush_r;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
    flush_r   <= rst_n && i_flush;
    if (!rst_n) begin
      cycle_r <= CYCLE_W'(1);
    end else if (32'(cycle_r) <= DONE_BY) begin
      cycle_r <= cycle_r + 1'b1;
    end
  end

  assign free = 32'(cycle_r) < FREE_CYCLES;

  // The DMA acts on a flush one cycle late, so the trackers restart with it.
  assign clear_n = rst_n && !i_flush && !flush_r;

  // COMMANDS
  // Every command is a single row of one or two whole beats from a
  // beat-aligned address into whole GLB words, so that beat k of a load is
  // GLB word glb_addr + k and GLB word k of a store is its beat k. The row
  // starts in the first 4 KiB page, where it meets the 512-byte and 4 KiB
  // burst limits like in any other page. Commands of a run carry one layer
  // tag and touch disjoint DRAM bytes and GLB words.
  function automatic bz_dma_cmd_t plain_cmd(logic long, logic [PAGE_BEAT_W-1:0] beat,
                                            glb_addr_t glb);
    bz_dma_cmd_t cmd;

    cmd          = '0;
    cmd.addr     = AXI_ADDR_W'({beat, 5'b0});
    cmd.len0     = long ? DMA_LEN_W'(64) : DMA_LEN_W'(32);
    cmd.cnt1     = DMA_CNT_W'(1);
    cmd.cnt2     = DMA_CNT_W'(1);
    cmd.cnt3     = DMA_CNT_W'(1);
    cmd.glb_addr = glb;
    return cmd;
  endfunction

  assign load_cmd  = plain_cmd(i_load_long, i_load_beat, i_load_glb);
  assign store_cmd = plain_cmd(i_store_long, i_store_beat, i_store_glb);

  // The helpers look at a few fields of whole commands
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [BEAT_IDX_W-1:0] cmd_beats(bz_dma_cmd_t cmd);
    return BEAT_IDX_W'(cmd.len0[DMA_LEN_W-1:5]);
  endfunction

  function automatic logic glb_fits(bz_dma_cmd_t cmd);
    return 32'(cmd.glb_addr) + 32'(cmd_beats(cmd)) <= GLB_MAX_BANKS * GLB_BANK_WORDS;
  endfunction

  function automatic logic dram_apart(bz_dma_cmd_t a, bz_dma_cmd_t b);
    return a.addr + AXI_ADDR_W'(a.len0) <= b.addr || b.addr + AXI_ADDR_W'(b.len0) <= a.addr;
  endfunction

  function automatic logic glb_apart(bz_dma_cmd_t a, bz_dma_cmd_t b);
    return 32'(a.glb_addr) + 32'(cmd_beats(a)) <= 32'(b.glb_addr) ||
        32'(b.glb_addr) + 32'(cmd_beats(b)) <= 32'(a.glb_addr);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic [RUN_W-1:0] loads_r;  // taken in the run
  logic [RUN_W-1:0] stores_r;
  logic [RUN_W-1:0] descs_r;
  logic load_take;
  logic store_take;
  logic desc_take;
  logic load_refused_r;
  logic store_refused_r;
  logic desc_refused_r;
  bz_dma_cmd_t load_last_r;
  bz_dma_cmd_t store_last_r;
  logic [AXI_ADDR_W-1:0] desc_last_r;
  bz_dma_cmd_t first_load_r;
  bz_dma_cmd_t first_store_r;

  assign load_take  = load_valid && load_ready;
  assign store_take = store_valid && store_ready;
  assign desc_take  = desc_req_valid && desc_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loads_r         <= '0;
      stores_r        <= '0;
      descs_r         <= '0;
      load_refused_r  <= 1'b0;
      store_refused_r <= 1'b0;
      desc_refused_r  <= 1'b0;
    end else begin
      loads_r         <= loads_r + RUN_W'(load_take);
      stores_r        <= stores_r + RUN_W'(store_take);
      descs_r         <= descs_r + RUN_W'(desc_take);
      load_refused_r  <= load_valid && !load_ready && !i_flush;
      store_refused_r <= store_valid && !store_ready && !i_flush;
      desc_refused_r  <= desc_req_valid && !desc_req_ready;
      if (load_take && loads_r == '0) begin
        first_load_r <= load_cmd;
      end
      if (store_take && stores_r == '0) begin
        first_store_r <= store_cmd;
      end
    end
    load_last_r  <= load_cmd;
    store_last_r <= store_cmd;
    desc_last_r  <= i_desc_req_addr;
  end

  // Commands of the current session, in the order taken
  bz_dma_cmd_t [1:0] load_cmd_r;
  logic        [1:0] load_held_r;
  logic        [1:0] load_err_r;  // an error beat of the load came
  bz_dma_cmd_t [1:0] store_cmd_r;
  logic        [1:0] store_held_r;
  logic        [1:0] load_dones_r;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      load_held_r  <= '0;
      store_held_r <= '0;
      load_dones_r <= '0;
    end else begin
      if (load_take) begin
        load_held_r[load_held_r[0]] <= 1'b1;
        load_cmd_r[load_held_r[0]]  <= load_cmd;
      end
      if (store_take) begin
        store_held_r[store_held_r[0]] <= 1'b1;
        store_cmd_r[store_held_r[0]]  <= store_cmd;
      end
      load_dones_r <= load_dones_r + 2'(load_done);
    end
  end

  // AXI READ SLAVE
  // Bursts of one ID return in order, with RLAST on the last beat. Two IDs
  // interleave freely. A presented beat is held until taken.
  logic [BURSTS-1:0][AXI_LEN_W-1:0] ar_len_r;
  logic [BURSTS-1:0][AXI_ADDR_W-1:0] ar_addr_r;
  logic [BURSTS-1:0] ar_tensor_r;
  logic [BURST_IDX_W:0] ar_count_r;
  logic [AXI_LEN_W-1:0] desc_beat_r;
  logic [AXI_LEN_W-1:0] tensor_beat_r;
  logic r_hs;
  logic ar_hs;
  logic r_refused_r;
  logic r_tensor_last_r;
  logic r_mark_last_r;
  axi_resp_e r_resp_last_r;
  logic ar_refused_r;

  assign ar_hs = axi_arvalid && i_axi_arready;
  assign r_hs  = i_axi_rvalid && axi_rready;

  // Oldest open burst of each ID
  logic desc_open;
  logic tensor_open;
  logic [BURST_IDX_W-1:0] desc_head;
  logic [BURST_IDX_W-1:0] tensor_head;
  logic [BURST_IDX_W:0] tensor_count;

  always_comb begin
    desc_open    = 1'b0;
    tensor_open  = 1'b0;
    desc_head    = '0;
    tensor_head  = '0;
    tensor_count = '0;
    for (int b = BURSTS - 1; b >= 0; b--) begin
      if (32'(b) < 32'(ar_count_r)) begin
        if (ar_tensor_r[b]) begin
          tensor_open  = 1'b1;
          tensor_head  = BURST_IDX_W'(b);
          tensor_count = tensor_count + 1'b1;
        end else begin
          desc_open = 1'b1;
          desc_head = BURST_IDX_W'(b);
        end
      end
    end
  end

  logic [BURST_IDX_W-1:0] r_burst;
  logic [  AXI_LEN_W-1:0] r_beat;
  logic [BURST_IDX_W-1:0] ar_slot;

  assign r_burst   = i_axi_rid_tensor ? tensor_head : desc_head;
  assign r_beat    = i_axi_rid_tensor ? tensor_beat_r : desc_beat_r;
  assign axi_rlast = r_beat == ar_len_r[r_burst];
  assign ar_slot   = BURST_IDX_W'(ar_count_r - (BURST_IDX_W + 1)'(r_hs && axi_rlast));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_count_r    <= '0;
      desc_beat_r   <= '0;
      tensor_beat_r <= '0;
      r_refused_r   <= 1'b0;
      ar_refused_r  <= 1'b0;
    end else begin
      // Retire the burst of an RLAST beat and shift the younger ones down
      if (r_hs && axi_rlast) begin
        for (int b = 0; b < BURSTS - 1; b++) begin
          if (b >= int'(r_burst)) begin
            ar_len_r[b]    <= ar_len_r[b+1];
            ar_addr_r[b]   <= ar_addr_r[b+1];
            ar_tensor_r[b] <= ar_tensor_r[b+1];
          end
        end
      end
      if (ar_hs) begin
        ar_len_r[ar_slot]    <= axi_arlen;
        ar_addr_r[ar_slot]   <= axi_araddr;
        ar_tensor_r[ar_slot] <= axi_arid == AXI_ID_TENSOR;
      end
      ar_count_r <= ar_count_r + (BURST_IDX_W + 1)'(ar_hs) - (BURST_IDX_W + 1)'(r_hs && axi_rlast);
      if (r_hs) begin
        if (i_axi_rid_tensor) begin
          tensor_beat_r <= axi_rlast ? '0 : tensor_beat_r + 1'b1;
        end else begin
          desc_beat_r <= axi_rlast ? '0 : desc_beat_r + 1'b1;
        end
      end
      r_refused_r  <= i_axi_rvalid && !axi_rready;
      ar_refused_r <= axi_arvalid && !i_axi_arready;
    end
    r_tensor_last_r <= i_axi_rid_tensor;
    r_mark_last_r   <= i_axi_rmark;
    r_resp_last_r   <= i_axi_rresp;
  end

  // AXI WRITE SLAVE
  // A response only for a burst whose address and last data beat are in
  logic [OPEN_W-1:0] aw_open_r;
  logic [OPEN_W-1:0] w_open_r;
  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic b_refused_r;
  logic aw_refused_r;
  logic w_refused_r;
  axi_resp_e b_resp_last_r;
  logic [AXI_STRB_W-1:0] w_strb_last_r;
  logic w_mark_last_r;
  logic w_last_last_r;

  assign aw_hs = axi_awvalid && i_axi_awready;
  assign w_hs  = axi_wvalid && i_axi_wready;
  assign b_hs  = i_axi_bvalid && axi_bready;

  // A W beat stays valid until it is taken, also across a flush, so a beat
  // that was presented while the trackers restarted belongs to the session
  // before them and is left out of the new one.
  logic w_carried_r;
  logic w_session;

  assign w_session = w_hs && !w_carried_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open_r    <= '0;
      w_open_r     <= '0;
      b_refused_r  <= 1'b0;
      aw_refused_r <= 1'b0;
      w_refused_r  <= 1'b0;
      w_carried_r  <= 1'b0;
    end else begin
      aw_open_r    <= aw_open_r + OPEN_W'(aw_hs) - OPEN_W'(b_hs);
      w_open_r     <= w_open_r + OPEN_W'(w_hs && axi_wlast) - OPEN_W'(b_hs);
      b_refused_r  <= i_axi_bvalid && !axi_bready;
      aw_refused_r <= axi_awvalid && !i_axi_awready;
      w_refused_r  <= axi_wvalid && !i_axi_wready;
      w_carried_r  <= axi_wvalid && !i_axi_wready && (!clear_n || w_carried_r);
    end
    b_resp_last_r <= i_axi_bresp;
    w_strb_last_r <= axi_wstrb;
    w_mark_last_r <= axi_wdata[0];
    w_last_last_r <= axi_wlast;
  end

  // GLB STORE PORT
  // Read data returns in order, at least GLB_RD_LATENCY + 1 cycles after
  // the handshake. Reads issued before a flush still return after it.
  logic glb_read;
  logic [GLB_RD_LATENCY:0] glb_read_age_r;
  logic [GLB_READS_W-1:0] glb_due_r;  // old enough and not returned
  logic [GLB_READS_W-1:0] glb_due;
  logic [GLB_READS_W-1:0] glb_open_r;  // handshakes less returns

  assign glb_read = glb_store_valid && i_glb_store_ready;
  assign glb_due  = glb_due_r + GLB_READS_W'(glb_read_age_r[GLB_RD_LATENCY]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      glb_read_age_r <= '0;
      glb_due_r      <= '0;
      glb_open_r     <= '0;
    end else begin
      glb_read_age_r <= {glb_read_age_r[GLB_RD_LATENCY-1:0], glb_read};
      glb_due_r      <= glb_due - GLB_READS_W'(i_glb_store_rvalid);
      glb_open_r     <= glb_open_r + GLB_READS_W'(glb_read) - GLB_READS_W'(i_glb_store_rvalid);
    end
  end

  // BACKPRESSURE
  // A cycle is held when any channel has a request that is not taken, or a
  // response that is due but not presented. Held cycles may come in any
  // pattern, on any channels, within the budget.
  logic r_withheld;
  logic b_withheld;
  logic glb_withheld;
  logic held;
  logic [STALL_W-1:0] stalls_r;
  logic stall_ok;
  logic r_withheld_r;
  logic b_withheld_r;
  logic glb_load_refused_r;
  logic glb_store_refused_r;

  assign r_withheld = (tensor_open || desc_open) && !i_axi_rvalid;
  assign b_withheld = aw_open_r != '0 && w_open_r != '0 && !i_axi_bvalid;
  assign glb_withheld = glb_due != '0 && !i_glb_store_rvalid;
  assign held = (axi_arvalid && !i_axi_arready) || (axi_awvalid && !i_axi_awready)
      || (axi_wvalid && !i_axi_wready) || (glb_load_valid && !i_glb_load_ready)
      || (glb_store_valid && !i_glb_store_ready) || r_withheld || b_withheld || glb_withheld;
  assign stall_ok = 32'(cycle_r) < STALL_UNTIL && 32'(stalls_r) < STALLS;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalls_r            <= '0;
      r_withheld_r        <= 1'b0;
      b_withheld_r        <= 1'b0;
      glb_load_refused_r  <= 1'b0;
      glb_store_refused_r <= 1'b0;
    end else begin
      stalls_r            <= stalls_r + STALL_W'(held);
      r_withheld_r        <= r_withheld;
      b_withheld_r        <= b_withheld;
      glb_load_refused_r  <= glb_load_valid && !i_glb_load_ready;
      glb_store_refused_r <= glb_store_valid && !i_glb_store_ready;
    end
  end

  // ERRORS AND FLUSH
  // After the free cycles a flush comes only after an error report, as
  // bz_cmd sends one, and at the latest FLUSH_WAIT cycles after it. The wait
  // lets everything in flight at the error reach the ports first.
  logic err_pending_r;
  logic [FLUSH_WAIT_W-1:0] err_wait_r;
  logic err_seen_r;  // error response of the layer since the session began
  logic [1:0] err_age_r;  // cycles since the first one, saturating
  logic layer_err;
  logic r_err;
  logic b_err;

  // Responses to transfers cut by a flush end before the session's first
  // command is taken, and belong to no layer of the session
  assign r_err = r_hs && i_axi_rid_tensor && i_axi_rresp inside {AXI_RESP_SLVERR, AXI_RESP_DECERR}
      && load_held_r[0];
  assign b_err = b_hs && i_axi_bresp inside {AXI_RESP_SLVERR, AXI_RESP_DECERR} && store_held_r[0];
  assign layer_err = err_seen_r || r_err || b_err;

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      err_pending_r <= 1'b0;
      err_wait_r    <= '0;
    end else if (err_valid) begin
      err_pending_r <= 1'b1;
    end else if (err_pending_r && 32'(err_wait_r) < FLUSH_WAIT) begin
      err_wait_r <= err_wait_r + 1'b1;
    end
    if (!clear_n) begin
      err_seen_r <= 1'b0;
      err_age_r  <= '0;
    end else begin
      err_seen_r <= layer_err;
      if (layer_err && err_age_r != 2'd3) begin
        err_age_r <= err_age_r + 1'b1;
      end
    end
  end

  // TRACKED READ BEAT
  // Any tensor beat of a load of the session, marked by bit 0 of its data.
  // The read engine looks at tensor data only to move it, so one marked
  // beat stands for any beat.
  logic [AXI_ADDR_W-1:0] r_addr;
  logic [1:0] r_load;  // loads of the session that hold the beat
  logic r_load_idx;
  logic beat_pick;
  logic beat_wait_r;
  logic beat_ok_r;  // OKAY, and no error beat of its load before it
  logic beat_load_r;
  logic beat_mid_held_r;  // last beat of its burst, after R was held back
  glb_addr_t beat_glb_r;
  logic [1:0] beat_writes_r;
  logic beat_write;
  logic beat_load_done;

  assign r_addr = ar_addr_r[r_burst] + AXI_ADDR_W'({r_beat, 5'b0});

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      r_load[l] = load_held_r[l] && r_addr >= load_cmd_r[l].addr
          && r_addr < load_cmd_r[l].addr + AXI_ADDR_W'(load_cmd_r[l].len0);
    end
  end

  assign r_load_idx = r_load[1];
  assign beat_pick = r_hs && i_axi_rid_tensor && i_pick_beat && !beat_wait_r && r_load != '0
      && clear_n;
  assign beat_write = glb_load_valid && i_glb_load_ready && glb_load_req.wdata[0];
  assign beat_load_done = load_done && beat_wait_r && load_dones_r == 2'(beat_load_r);

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      beat_wait_r   <= 1'b0;
      beat_writes_r <= '0;
      load_err_r    <= '0;
    end else begin
      if (load_take) begin
        load_err_r[load_held_r[0]] <= 1'b0;
      end
      if (r_err) begin
        load_err_r <= load_err_r | r_load;
      end
      if (beat_pick) begin
        beat_wait_r <= 1'b1;
        beat_ok_r <= !load_err_r[r_load_idx] && !r_err;
        beat_load_r <= r_load_idx;
        beat_mid_held_r <= axi_rlast && tensor_beat_r != '0 && r_withheld_r;
        beat_glb_r  <= load_cmd_r[r_load_idx].glb_addr
            + glb_addr_t'((r_addr - load_cmd_r[r_load_idx].addr) >> 5);
      end
      if (beat_write) begin
        beat_writes_r <= beat_writes_r + 1'b1;
      end
    end
  end

  // TRACKED STORE WORD
  // Any GLB word read for a store of the session, marked by bit 0 of its
  // data. Its W beat is found by counting the W beats of the session, which
  // follow the stores in the order taken.
  logic [1:0] read_store;
  logic read_store_idx;
  logic word_pick;
  logic word_wait_r;  // picked, not yet returned
  logic word_back_r;  // returned
  logic [GLB_READS_W-1:0] word_ahead_r;  // reads that return before it
  logic [BEAT_IDX_W-1:0] word_beat_r;  // W beat of the session that carries it
  logic word_store_r;
  logic [1:0] word_sends_r;
  logic [BEAT_IDX_W-1:0] w_beats_r;
  logic word_return;
  logic word_send;
  logic [1:0] store_dones_r;
  logic word_store_done;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      read_store[s] = store_held_r[s] && glb_store_req.addr >= store_cmd_r[s].glb_addr
          && 32'(glb_store_req.addr) < 32'(store_cmd_r[s].glb_addr) + 32'(cmd_beats(store_cmd_r[s]))
          ;
    end
  end

  assign read_store_idx = read_store[1];
  assign word_pick = glb_read && i_pick_word && !word_wait_r && !word_back_r && read_store != '0
      && clear_n;
  assign word_return = i_glb_store_rvalid && word_wait_r && word_ahead_r == '0;
  assign word_send = w_session && axi_wstrb[0] && axi_wdata[0];
  assign word_store_done = store_done && (word_wait_r || word_back_r)
      && store_dones_r == 2'(word_store_r);

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      word_wait_r   <= 1'b0;
      word_back_r   <= 1'b0;
      word_sends_r  <= '0;
      w_beats_r     <= '0;
      store_dones_r <= '0;
    end else begin
      if (word_pick) begin
        word_wait_r <= 1'b1;
        word_ahead_r <= glb_open_r - GLB_READS_W'(i_glb_store_rvalid);
        word_store_r <= read_store_idx;
        word_beat_r <= (read_store_idx ? cmd_beats(
            store_cmd_r[0]
        ) : '0) + BEAT_IDX_W'(glb_store_req.addr - store_cmd_r[read_store_idx].glb_addr);
      end else if (word_return) begin
        word_wait_r <= 1'b0;
        word_back_r <= 1'b1;
      end else if (word_wait_r && i_glb_store_rvalid) begin
        word_ahead_r <= word_ahead_r - 1'b1;
      end
      if (word_send) begin
        word_sends_r <= word_sends_r + 1'b1;
      end
      if (w_session && store_held_r[0]) begin
        w_beats_r <= w_beats_r + 1'b1;
      end
      store_dones_r <= store_dones_r + 2'(store_done);
    end
  end

  // ENVIRONMENT RULES
  logic rules_ok;

  always_comb begin
    rules_ok = 1'b1;
    if (rst_n) begin
      // Commands
      if (i_load_valid) begin
        rules_ok &= (glb_fits(load_cmd) && 32'(loads_r) < LOADS && (free || load_refused_r));
        rules_ok &= (loads_r == '0 || dram_apart(load_cmd, first_load_r));
      end
      if (i_store_valid) begin
        rules_ok &= (glb_fits(store_cmd) && 32'(stores_r) < STORES && (free || store_refused_r));
        rules_ok &= (stores_r == '0 || glb_apart(store_cmd, first_store_r));
      end
      if (i_desc_req_valid) begin
        rules_ok &= (i_desc_req_addr[6:0] == '0 && 32'(descs_r) < DESCS && (free || desc_refused_r));
      end
      if (load_refused_r && !i_flush) begin
        rules_ok &= (i_load_valid && load_cmd == load_last_r);
      end
      if (store_refused_r && !i_flush) begin
        rules_ok &= (i_store_valid && store_cmd == store_last_r);
      end
      if (desc_refused_r) begin
        rules_ok &= (i_desc_req_valid && i_desc_req_addr == desc_last_r);
      end

      // Read channel
      if (i_axi_rvalid) begin
        rules_ok &= (i_axi_rid_tensor ? tensor_open : desc_open);
        rules_ok &= (i_axi_rresp != AXI_RESP_EXOKAY);
      end
      if (r_refused_r) begin
        rules_ok &= (i_axi_rvalid && i_axi_rid_tensor == r_tensor_last_r
            && i_axi_rmark == r_mark_last_r && i_axi_rresp == r_resp_last_r);
      end
      if (r_hs && i_axi_rid_tensor) begin
        rules_ok &= (i_axi_rmark == beat_pick);
      end

      // Write channel
      if (i_axi_bvalid) begin
        rules_ok &= (aw_open_r != '0 && w_open_r != '0 && i_axi_bresp != AXI_RESP_EXOKAY);
      end
      if (b_refused_r) begin
        rules_ok &= (i_axi_bvalid && i_axi_bresp == b_resp_last_r);
      end

      // GLB store returns
      if (i_glb_store_rvalid) begin
        rules_ok &= (glb_due != '0 && i_glb_store_rmark == word_return);
      end

      // Flush
      if (!free) begin
        rules_ok &= (!i_flush || err_pending_r);
        rules_ok &= (i_flush || !(err_pending_r && 32'(err_wait_r) >= FLUSH_WAIT));
      end

      // Every answer at once outside the stall budget
      if (!stall_ok) begin
        rules_ok &= (i_axi_arready && i_axi_awready && i_axi_wready);
        rules_ok &= (i_glb_load_ready && i_glb_store_ready);
        rules_ok &= (i_axi_rvalid == (tensor_open || desc_open));
        rules_ok &= (i_axi_bvalid == (aw_open_r != '0 && w_open_r != '0));
        rules_ok &= (i_glb_store_rvalid == (glb_due != '0));
      end
    end
  end

  // A simulation checks the rules at the clock edge, because its testbench
  // changes the inputs between edges. A later reset only restarts the run,
  // from a state that the reset of cycle 0 already covers, so the proof
  // takes one reset and the testbench many.
`ifdef VERILATOR
  m_environment_rules :
  assert property (@(posedge clk) !started_r |-> !rst_n);

  m_environment_rules_kept :
  assert property (@(posedge clk) rules_ok);
`else
  always_comb begin
    assume (rst_n == started_r);
    assume (rules_ok);
  end
`endif

  // FORMAL PROPERTIES
  logic ar_first;
  logic aw_first;
  logic w_first;
  logic ended;  // nothing outstanding and nothing left to start

  assign ar_first = axi_arvalid && !ar_refused_r && axi_arid == AXI_ID_TENSOR;
  assign aw_first = axi_awvalid && !aw_refused_r;
  assign w_first = axi_wvalid && !w_refused_r;

  assign ended = idle && ar_count_r == '0 && aw_open_r == '0 && w_open_r == '0
      && glb_open_r == '0 && !load_valid && !store_valid && !desc_req_valid
      && !err_pending_r;

`ifndef VERILATOR
  always_comb begin
    if (clear_n) begin
      // A read beat reaches the GLB at most once, only at its word, and
      // never after an error beat of its load
      assert (beat_writes_r <= 2'd1);
      assert (!beat_write
          || (beat_wait_r && beat_ok_r && beat_writes_r == '0 && glb_load_req.addr == beat_glb_r));

      // Every good beat is written by the time its load is done
      assert (!(beat_load_done && beat_ok_r) || beat_writes_r == 2'd1 || beat_write);

      // A store word becomes one W beat, at its place in the order of the
      // session, and the beats of the session's stores have every strobe
      // set, until an error response of the layer. Bursts cut by a flush end before the
      // session's first store is taken.
      assert (word_sends_r <= 2'd1);
      assert (!word_send || (word_back_r && word_sends_r == '0));
      if (!layer_err) begin
        assert (!(w_session && store_held_r[0]) || axi_wstrb == '1);
        assert (!word_send || w_beats_r == word_beat_r);
        assert (!(w_session && (word_wait_r || word_back_r) && w_beats_r == word_beat_r) || word_send);
        assert (!word_store_done || word_sends_r == 2'd1);
      end

      // The error bounds of the interface. No tensor read burst, write
      // burst or strobed W beat of the layer is presented first after the
      // cycle after its first error response, read or write.
      assert (!(ar_first && err_age_r >= 2'd2));
      assert (!(aw_first && err_age_r >= 2'd2));
      assert (!(w_first && axi_wstrb != '0 && err_age_r >= 2'd2));
    end

    // A refused W beat is presented again unchanged, also across a flush
    if (rst_n && w_refused_r) begin
      assert (axi_wvalid && axi_wstrb == w_strb_last_r && axi_wdata[0] == w_mark_last_r
          && axi_wlast == w_last_last_r);
    end

    // Every run has ended by DONE_BY, with every write burst whose address
    // was presented given all its beats
    if (rst_n && 32'(cycle_r) >= DONE_BY) begin
      assert (ended);
    end
  end

  // COVERS
  // The tracked events are reached at the sizes that collide and, where
  // stalls come late, under held readies, late responses and the whole budget
  always_comb begin
    if (clear_n && LOADS > 0) begin
      cover (beat_pick && tensor_count == 3'd2);
      if (LOADS > 1) begin
        cover (beat_write && tensor_count == 3'd2);
        cover (beat_write && load_held_r == 2'b11);
        cover (ar_hs && axi_arid == AXI_ID_TENSOR && axi_arlen == AXI_LEN_W'(1)
            && tensor_count == 3'd1);
      end
      if (STALL_UNTIL > DONE_BY) begin
        cover (ar_hs && ar_refused_r && axi_arid == AXI_ID_TENSOR && tensor_count == 3'd1);
        cover (r_hs && i_axi_rid_tensor && axi_rlast && tensor_beat_r != '0 && r_withheld_r);
        cover (beat_write && glb_load_refused_r);
        cover (beat_write && 32'(stalls_r) == STALLS);
        cover (beat_write && beat_mid_held_r);
      end
    end
    if (clear_n && STORES > 0) begin
      cover (word_send && aw_open_r == 4'd2);
      if (STORES > 1) begin
        cover (word_send && store_held_r == 2'b11);
        cover (aw_hs && axi_awlen == AXI_LEN_W'(1) && aw_open_r == 4'd1);
      end
      if (STALL_UNTIL > DONE_BY) begin
        cover (aw_hs && aw_refused_r && aw_open_r == 4'd1);
        cover (word_send && axi_wlast && w_refused_r);
        cover (word_pick && glb_store_refused_r);
        cover (b_hs && b_withheld_r && aw_open_r == 4'd2);
        cover (word_send && 32'(stalls_r) == STALLS);
      end
    end
    if (rst_n && STORES > 0 && STALL_UNTIL > DONE_BY) begin
      cover (w_hs && w_carried_r && axi_wstrb != '0);
    end
  end
`endif

  // SIMULATION PROPERTIES
`ifdef VERILATOR
  a_beat_once_at_word :
  assert property (@(posedge clk) disable iff (!clear_n)
      beat_write |-> beat_wait_r && beat_ok_r && beat_writes_r == '0
      && glb_load_req.addr == beat_glb_r);

  a_beat_by_load_done :
  assert property (@(posedge clk) disable iff (!clear_n)
      beat_load_done && beat_ok_r |-> beat_writes_r == 2'd1 || beat_write);

  a_word_once :
  assert property (@(posedge clk) disable iff (!clear_n)
      word_send |-> word_back_r && word_sends_r == '0);

  a_word_in_order :
  assert property (@(posedge clk) disable iff (!clear_n || layer_err)
      w_session && (word_wait_r || word_back_r) && w_beats_r == word_beat_r |-> word_send);

  a_word_at_its_beat :
  assert property (@(posedge clk) disable iff (!clear_n || layer_err)
      word_send |-> w_beats_r == word_beat_r);

  a_full_strobes :
  assert property (@(posedge clk) disable iff (!clear_n || layer_err)
      w_session && store_held_r[0] |-> axi_wstrb == '1);

  a_word_by_store_done :
  assert property (@(posedge clk) disable iff (!clear_n || layer_err)
      word_store_done |-> word_sends_r == 2'd1);

  a_no_read_after_error :
  assert property (@(posedge clk) disable iff (!clear_n) ar_first |-> err_age_r < 2'd2);

  a_no_write_after_error :
  assert property (@(posedge clk) disable iff (!clear_n)
      aw_first || (w_first && axi_wstrb != '0) |-> err_age_r < 2'd2);

  c_beat_with_two_reads :
  cover property (@(posedge clk) disable iff (!clear_n) beat_write && tensor_count == 3'd2);

  c_two_beat_read :
  cover property (@(posedge clk) disable iff (!clear_n)
      ar_hs && axi_arid == AXI_ID_TENSOR && axi_arlen == AXI_LEN_W'(1));

  c_word_with_two_writes :
  cover property (@(posedge clk) disable iff (!clear_n) word_send && aw_open_r == 4'd2);

  c_two_beat_write :
  cover property (@(posedge clk) disable iff (!clear_n) aw_hs && axi_awlen == AXI_LEN_W'(1));

  c_last_beat_after_withheld_r :
  cover property (@(posedge clk) disable iff (!clear_n)
      r_hs && i_axi_rid_tensor && axi_rlast && tensor_beat_r != '0 && r_withheld_r);

  c_last_word_after_held_wready :
  cover property (@(posedge clk) disable iff (!clear_n) word_send && axi_wlast && w_refused_r);

  c_tracked_last_beat_after_held_r :
  cover property (@(posedge clk) disable iff (!clear_n) beat_write && beat_mid_held_r);

  c_beat_after_held_glb :
  cover property (@(posedge clk) disable iff (!clear_n) beat_write && glb_load_refused_r);

  c_word_after_held_glb :
  cover property (@(posedge clk) disable iff (!clear_n) word_pick && glb_store_refused_r);

  c_response_after_withheld_b :
  cover property (@(posedge clk) disable iff (!clear_n) b_hs && b_withheld_r && aw_open_r == 4'd2);

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_refused_r |-> axi_wvalid && axi_wstrb == w_strb_last_r && axi_wdata[0] == w_mark_last_r
      && axi_wlast == w_last_last_r);

  c_strobed_beat_across_flush :
  cover property (@(posedge clk) disable iff (!rst_n) w_hs && w_carried_r && axi_wstrb != '0);

  a_run_ends :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(cycle_r) >= DONE_BY |-> ended);
`endif

endmodule
