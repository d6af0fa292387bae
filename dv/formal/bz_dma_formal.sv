// Formal harness of the DMA beat tracking between AXI and the GLB ports.
module bz_dma_formal
  import bz_pkg::*;
  import bz_dma_pkg::*;
  import bz_desc_pkg::*;
  import bz_glb_pkg::*;
  import bz_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_flush,

    input logic      i_axi_awready,
    input logic      i_axi_wready,
    input axi_resp_e i_axi_bresp,
    input logic      i_axi_bvalid,
    input logic      i_axi_arready,
    input logic      i_axi_rid_tensor,  // else the descriptor ID
    input glb_word_t i_axi_rdata,
    input axi_resp_e i_axi_rresp,
    input logic      i_axi_rvalid,

    input logic                  i_desc_req_valid,
    input logic [AXI_ADDR_W-1:0] i_desc_req_addr,

    input logic        i_load_valid,
    input bz_dma_cmd_t i_load_cmd,
    input logic        i_store_valid,
    input bz_dma_cmd_t i_store_cmd,

    input logic      i_glb_load_ready,
    input logic      i_glb_store_ready,
    input logic      i_glb_store_rvalid,
    input glb_word_t i_glb_store_rdata,

    input logic i_pick_beat,
    input logic i_pick_word
);

  localparam int BURSTS = 2 * AXI_MAX_READS;
  localparam int BURST_IDX_W = $clog2(BURSTS);
  localparam int BEAT_IDX_W = $clog2(AXI_MAX_BEATS);
  localparam int WORDS_W = DMA_LEN_W;
  localparam int READS_W = $clog2(GLB_PORT_READS + 1);

  // DESIGN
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

  assign axi_rid = i_axi_rid_tensor ? AXI_ID_TENSOR : AXI_ID_DESC;

  bz_dma u_dma (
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
      .i_axi_rdata        (i_axi_rdata),
      .i_axi_rresp        (i_axi_rresp),
      .i_axi_rlast        (axi_rlast),
      .i_axi_rvalid       (i_axi_rvalid),
      .o_axi_rready       (axi_rready),
      .i_desc_req_valid   (i_desc_req_valid),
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
      .i_load_valid       (i_load_valid),
      .o_load_ready       (load_ready),
      .i_load_cmd         (i_load_cmd),
      .o_load_done        (load_done),
      .i_store_valid      (i_store_valid),
      .o_store_ready      (store_ready),
      .i_store_cmd        (i_store_cmd),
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
      .i_glb_store_rdata  (i_glb_store_rdata),
      .i_flush            (i_flush),
      .o_idle             (idle),
      .o_count            (count)
  );

  logic unused_outputs;

  assign unused_outputs = ^{axi_awid, axi_awsize, axi_awburst, axi_awlock, axi_awcache, axi_awprot,
      axi_awqos, axi_arsize, axi_arburst, axi_arlock, axi_arcache, axi_arprot, axi_arqos,
      desc_req_ready, desc_valid, desc_data, desc_resp, rec_ready, rec_done, rec_resp,
      store_read_done, store_done, layer_wr_done, layer_wr_done_tag, err_valid, err, count,
      axi_wstrb, axi_wdata[AXI_DATA_W-1:1], glb_load_req.we, glb_load_req.wdata[GLB_WORD_W-1:1],
      glb_store_req.we, glb_store_req.wdata, idle, axi_awaddr, axi_awlen, axi_wlast};

  // SESSION
  // Formal runs start from this value, and a simulation starts in reset.
  // verilator lint_off PROCASSINIT
  logic started_r = 1'b0;
  // verilator lint_on PROCASSINIT
  logic clear_n;
  logic flush_r;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
    flush_r   <= rst_n && i_flush;
  end

  // The DMA acts on a flush one cycle late, so the trackers restart with it.
  assign clear_n = rst_n && !i_flush && !flush_r;

  // COMMANDS
  // One load and one store command at a time, each a single row of whole
  // beats from a beat-aligned address into whole GLB words, so that beat k
  // of a command is GLB word glb_addr + k. The commands' other fields take
  // any legal value.
  logic        load_busy_r;
  logic        store_busy_r;
  bz_dma_cmd_t load_cmd_r;
  bz_dma_cmd_t store_cmd_r;
  logic        load_take;
  logic        store_take;

  assign load_take  = i_load_valid && load_ready;
  assign store_take = i_store_valid && store_ready;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      load_busy_r  <= 1'b0;
      store_busy_r <= 1'b0;
    end else begin
      if (load_take) begin
        load_busy_r <= 1'b1;
        load_cmd_r  <= i_load_cmd;
      end else if (load_done) begin
        load_busy_r <= 1'b0;
      end
      if (store_take) begin
        store_busy_r <= 1'b1;
        store_cmd_r  <= i_store_cmd;
      end else if (store_done) begin
        store_busy_r <= 1'b0;
      end
    end
  end

  function automatic logic plain_row(bz_dma_cmd_t cmd);
    return cmd.addr[4:0] == '0 && cmd.len0[4:0] == '0 && cmd.len0 != '0 && cmd.cnt1 == 16'd1
        && cmd.cnt2 == 16'd1 && cmd.cnt3 == 16'd1 && cmd.glb_offset == '0 && !cmd.pack1
        && cmd.ring_size == '0
        && 32'(cmd.glb_addr) + 32'(cmd.len0[DMA_LEN_W-1:5]) <= GLB_MAX_BANKS * GLB_BANK_WORDS;
  endfunction

  // AXI READ SLAVE
  // Bursts of one ID return in order, with RLAST on the last beat. Two IDs
  // interleave freely. A presented beat is held until taken.
  logic      [   BURSTS-1:0][ AXI_LEN_W-1:0] ar_len_r;
  logic      [   BURSTS-1:0][AXI_ADDR_W-1:0] ar_addr_r;
  logic      [   BURSTS-1:0]                 ar_tensor_r;
  logic      [BURST_IDX_W:0]                 ar_count_r;
  logic      [AXI_LEN_W-1:0]                 desc_beat_r;
  logic      [AXI_LEN_W-1:0]                 tensor_beat_r;
  logic                                      r_hs;
  logic                                      ar_hs;
  logic                                      r_refused_r;
  logic                                      r_tensor_last_r;
  glb_word_t                                 r_data_last_r;
  axi_resp_e                                 r_resp_last_r;

  assign ar_hs = axi_arvalid && i_axi_arready;
  assign r_hs  = i_axi_rvalid && axi_rready;

  // Oldest open burst of each ID
  logic                   desc_open;
  logic                   tensor_open;
  logic [BURST_IDX_W-1:0] desc_head;
  logic [BURST_IDX_W-1:0] tensor_head;

  always_comb begin
    desc_open   = 1'b0;
    tensor_open = 1'b0;
    desc_head   = '0;
    tensor_head = '0;
    for (int b = BURSTS - 1; b >= 0; b--) begin
      if (32'(b) < 32'(ar_count_r)) begin
        if (ar_tensor_r[b]) begin
          tensor_open = 1'b1;
          tensor_head = BURST_IDX_W'(b);
        end else begin
          desc_open = 1'b1;
          desc_head = BURST_IDX_W'(b);
        end
      end
    end
  end

  logic [BURST_IDX_W-1:0] r_burst;
  logic [  AXI_LEN_W-1:0] r_beat;

  assign r_burst   = i_axi_rid_tensor ? tensor_head : desc_head;
  assign r_beat    = i_axi_rid_tensor ? tensor_beat_r : desc_beat_r;
  assign axi_rlast = r_beat == ar_len_r[r_burst];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_count_r    <= '0;
      desc_beat_r   <= '0;
      tensor_beat_r <= '0;
      r_refused_r   <= 1'b0;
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
        ar_len_r[BURST_IDX_W'(ar_count_r-BURST_IDX_W'(r_hs&&axi_rlast))] <= axi_arlen;
        ar_addr_r[BURST_IDX_W'(ar_count_r-BURST_IDX_W'(r_hs&&axi_rlast))] <= axi_araddr;
        ar_tensor_r[BURST_IDX_W'(ar_count_r - BURST_IDX_W'(r_hs && axi_rlast))] <=
            axi_arid == AXI_ID_TENSOR;
      end
      ar_count_r <= ar_count_r + (BURST_IDX_W + 1)'(ar_hs) - (BURST_IDX_W + 1)'(r_hs && axi_rlast);
      if (r_hs) begin
        if (i_axi_rid_tensor) begin
          tensor_beat_r <= axi_rlast ? '0 : tensor_beat_r + 1'b1;
        end else begin
          desc_beat_r <= axi_rlast ? '0 : desc_beat_r + 1'b1;
        end
      end
      r_refused_r <= i_axi_rvalid && !axi_rready;
    end
    r_tensor_last_r <= i_axi_rid_tensor;
    r_data_last_r   <= i_axi_rdata;
    r_resp_last_r   <= i_axi_rresp;
  end

  // AXI WRITE SLAVE
  // A response only for a burst whose address and last data beat are in
  logic      [BURST_IDX_W+1:0] aw_open_r;
  logic      [BURST_IDX_W+1:0] w_open_r;
  logic                        b_hs;
  logic                        b_refused_r;
  axi_resp_e                   b_resp_last_r;

  assign b_hs = i_axi_bvalid && axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open_r   <= '0;
      w_open_r    <= '0;
      b_refused_r <= 1'b0;
    end else begin
      aw_open_r   <= aw_open_r + (BURST_IDX_W + 2)'(axi_awvalid && i_axi_awready)
          - (BURST_IDX_W + 2)'(b_hs);
      w_open_r    <= w_open_r + (BURST_IDX_W + 2)'(axi_wvalid && i_axi_wready && axi_wlast)
          - (BURST_IDX_W + 2)'(b_hs);
      b_refused_r <= i_axi_bvalid && !axi_bready;
    end
    b_resp_last_r <= i_axi_bresp;
  end

  // TRACKED READ BEAT
  // Any tensor beat of the current load, marked by bit 0 of its data. The
  // read engine looks at tensor data only to move it, so one marked beat
  // stands for any beat.
  logic                       beat_pick;
  logic                       beat_wait_r;
  logic                       beat_ok_r;  // OKAY, and no error beat of its load before it
  glb_addr_t                  beat_glb_r;
  logic      [           1:0] beat_writes_r;
  logic                       load_error_r;
  logic      [AXI_ADDR_W-1:0] r_addr;

  assign r_addr = ar_addr_r[r_burst] + AXI_ADDR_W'({r_beat, 5'b0});
  assign beat_pick = r_hs && i_axi_rid_tensor && i_pick_beat && !beat_wait_r && load_busy_r
      && clear_n;

  always_ff @(posedge clk) begin
    if (!clear_n) begin
      beat_wait_r   <= 1'b0;
      beat_writes_r <= '0;
      load_error_r  <= 1'b0;
    end else begin
      if (load_take) begin
        load_error_r <= 1'b0;
      end else if (r_hs && i_axi_rid_tensor && i_axi_rresp inside {AXI_RESP_SLVERR, AXI_RESP_DECERR}) begin
        load_error_r <= 1'b1;
      end
      if (beat_pick) begin
        beat_wait_r <= 1'b1;
        beat_ok_r   <= !load_error_r && !(i_axi_rresp inside {AXI_RESP_SLVERR, AXI_RESP_DECERR});
        beat_glb_r  <= load_cmd_r.glb_addr + glb_addr_t'((r_addr - load_cmd_r.addr) >> 5);
      end
      if (glb_load_valid && i_glb_load_ready && glb_load_req.wdata[0]) begin
        beat_writes_r <= beat_writes_r + 1'b1;
      end
    end
  end

  always_comb begin
    if (!started_r) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      if (i_load_valid) begin
        assume (plain_row(i_load_cmd) && !load_busy_r);
      end
      if (i_store_valid) begin
        assume (plain_row(i_store_cmd) && !store_busy_r);
      end
      if (i_axi_rvalid) begin
        assume (i_axi_rid_tensor ? tensor_open : desc_open);
      end
      if (i_axi_bvalid) begin
        assume (aw_open_r != '0 && w_open_r != '0);
      end
      if (b_refused_r) begin
        assume (i_axi_bvalid && i_axi_bresp == b_resp_last_r);
      end
      if (r_refused_r) begin
        assume (i_axi_rvalid && i_axi_rid_tensor == r_tensor_last_r
            && i_axi_rdata == r_data_last_r && i_axi_rresp == r_resp_last_r);
      end
      if (r_hs && i_axi_rid_tensor) begin
        assume (i_axi_rdata[0] == beat_pick);
      end
    end
  end

  // FORMAL PROPERTIES
  always_comb begin
    if (clear_n) begin
      // A read beat reaches the GLB at most once, and only at its word
      assert (beat_writes_r <= 2'd1);
      assert (!(glb_load_valid && i_glb_load_ready && glb_load_req.wdata[0])
          || (beat_wait_r && beat_ok_r && beat_writes_r == '0 && glb_load_req.addr == beat_glb_r));

      // Every good beat is written by the time its load is done
      assert (!(load_done && beat_wait_r && beat_ok_r) || beat_writes_r == 2'd1
          || (glb_load_valid && i_glb_load_ready && glb_load_req.wdata[0]));
    end
  end

endmodule
