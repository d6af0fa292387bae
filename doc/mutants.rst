Mutation testing
================

We check the tests by planting one-line faults in copies of the RTL. Every
row below is a deliberate test bug. The runner copies the tree, changes the
one line in the copy, builds the copy and runs tests against it. No row is a
switch, option or define of the product, and the shipped RTL never carries a
mutant.

Drawing
-------

``make mutants-draw`` tops every unit up to eight rows and ``rtl/lib`` up to
four. The operators come round in turn from a fixed list:

- inverted condition
- wrong operand
- off by one
- stuck bit
- wrong reset value
- dropped statement
- wrong state transition

Each row's line is drawn with ``shuf`` on the seed ``bozcaada-mutants`` among
the unit's lines of one class that the operator applies to, and the classes
alternate, so half of each unit's new rows are control logic (conditions,
states, handshakes, counters and pointers). Declarations, assertions and
reset conditions are never drawn. The fault is kept only when slang still
elaborates the design with it, and the next line is drawn otherwise. The
rows up to M39 were drawn earlier from one pool of 30 with the operators of
that time, and their ``wrong operator`` rows swap one binary operator.

A later draw only adds rows. A row leaves the table only when its copy does
not build or its line is gone. Rows M04, M09 to M11, M13 to M15, M18 and M20
left when their lines were rewritten or removed (``bz_seq_layer.sv`` and
``bz_seq_div.sv`` were deleted, the weight-load condition of
``bz_seq_load.sv`` was rewritten, ``bz_cmd_window.sv`` was split out of
``bz_cmd.sv`` with its own port names, and the line of M13 in
``bz_dma_wr.sv`` gained a second condition).

Running
-------

A mutant first runs its unit's own tests in the order that
``scripts/mutants.py`` lists them and stops at the first that fails. A
survivor then runs ``top_smoke``, ``top_random_small_s1`` and
``top_random_small_s2`` on the small top-level build, which contains every
unit. A test kills the mutant when it fails on its own checks, an assertion
or its cycle watchdog. A build error or a wall-clock time-out is no kill.
Lint warnings are turned off in the copy, because a fault often leaves a
signal unused and the warning would stop the build before any test ran.

The runner finds each row's old text at the line nearest its recorded line
and moves the row there, so rows follow their lines when the RTL is edited.
A row whose text is gone is reported and fails the run.

The Test column names the test that killed the row. A row that is proved
equivalent has its proof in ``dv/eqy`` and is listed under Equivalence
proofs below.

.. list-table::
   :header-rows: 1
   :widths: 5 20 5 12 25 25 12 16

   * - Id
     - File
     - Line
     - Operator
     - Old text
     - New text
     - Test
     - Result
   * - M01
     - ``rtl/ppu/bz_ppu_intake.sv``
     - 268
     - inverted condition
     - ``if (accept) begin``
     - ``if (!(accept)) begin``
     - ppu_random_s5
     - not yet run
   * - M02
     - ``rtl/ppu/bz_ppu_intake.sv``
     - 349
     - wrong reset value
     - ``ready_r    <= 1'b0;``
     - ``ready_r    <= 1'b1;``
     - ppu_random_s5
     - not yet run
   * - M03
     - ``rtl/pe/bz_pe_chain.sv``
     - 188
     - inverted condition
     - ``if (send) begin``
     - ``if (!(send)) begin``
     - pe_random_head
     - not yet run
   * - M05
     - ``rtl/dma/bz_dma_wr.sv``
     - 495
     - wrong reset value
     - ``err_valid_r  <= 1'b0;``
     - ``err_valid_r  <= 1'b1;``
     - dma_random_s1
     - not yet run
   * - M06
     - ``rtl/feed/bz_feed_ifmap.sv``
     - 149
     - inverted condition
     - ``if (!clear_n || cmd_pop) begin``
     - ``if (!(!clear_n || cmd_pop)) begin``
     - feed_random
     - not yet run
   * - M07
     - ``rtl/dma/bz_dma_rd_data.sv``
     - 222
     - inverted condition
     - ``if (take_piece) begin``
     - ``if (!(take_piece)) begin``
     - dma_random_s1
     - not yet run
   * - M08
     - ``rtl/dma/bz_dma_wr.sv``
     - 245
     - stuck bit
     - ``aw_valid_r <= 1'b0;``
     - ``aw_valid_r <= 1'b1;``
     - dma_random_s1
     - not yet run
   * - M12
     - ``rtl/seq/bz_seq_pass.sv``
     - 238
     - inverted condition
     - ``if (i_mark_ready) begin``
     - ``if (!(i_mark_ready)) begin``
     - seq_conv
     - not yet run
   * - M16
     - ``rtl/seq/bz_seq_pass.sv``
     - 255
     - wrong operator
     - ``passes_r <= passes_r + 1'b1;``
     - ``passes_r <= passes_r + 1'b0;``
     - seq_conv
     - not yet run
   * - M17
     - ``rtl/cmd/bz_cmd_check_decode.sv``
     - 130
     - wrong reset value
     - ``a_is_fence      <= 1'b0;``
     - ``a_is_fence      <= 1'b1;``
     - cmd_full
     - not yet run
   * - M19
     - ``rtl/cmd/bz_cmd_check.sv``
     - 453
     - stuck bit
     - ``overlap_free = 1'b0;``
     - ``overlap_free = 1'b1;``
     - cmd_full
     - not yet run
   * - M21
     - ``rtl/noc/bz_noc_row.sv``
     - 138
     - wrong operator
     - ``o_pe_cfg[col].tail    = pend_col_used[col] && pend_row_tail;``
     - ``o_pe_cfg[col].tail    = pend_col_used[col] || pend_row_tail;``
     - noc_mcast_4x4
     - not yet run
   * - M22
     - ``rtl/noc/bz_noc_psum_out.sv``
     - 161
     - off by one
     - ``assign pair_full[col] = count_r >= COUNT_W'(2);``
     - ``assign pair_full[col] = count_r > COUNT_W'(2);``
     - noc_psum_4x4
     - not yet run
   * - M23
     - ``rtl/feed/bz_feed_ifmap.sv``
     - 88
     - off by one
     - ``weave_log = 2'd0;``
     - ``weave_log = 2'd1;``
     - feed_random
     - not yet run
   * - M24
     - ``rtl/pe/bz_pe_weight.sv``
     - 155
     - stuck bit
     - ``busy_r       <= 1'b0;``
     - ``busy_r       <= 1'b1;``
     - pe_random_head
     - not yet run
   * - M25
     - ``rtl/seq/bz_seq_build.sv``
     - 365
     - wrong operator
     - ``low_hi_r <= IMG_W'(h0_r + eu_last_r + ROW_WIDTH'(r_max_r));``
     - ``low_hi_r <= IMG_W'(h0_r - eu_last_r + ROW_WIDTH'(r_max_r));``
     - seq_conv
     - not yet run
   * - M26
     - ``rtl/dma/bz_dma_wr.sv``
     - 493
     - wrong reset value
     - ``store_done_r <= 1'b0;``
     - ``store_done_r <= 1'b1;``
     - dma_random_s1
     - not yet run
   * - M27
     - ``rtl/dma/bz_dma_wr.sv``
     - 458
     - wrong operator
     - ``assign b_hs = i_axi_bvalid && o_axi_bready;``
     - ``assign b_hs = i_axi_bvalid || o_axi_bready;``
     - dma_random_s1
     - not yet run
   * - M28
     - ``rtl/ppu/bz_ppu_intake.sv``
     - 91
     - stuck bit
     - ``slot_summed_nxt[sum_slot_r] = 1'b1;``
     - ``slot_summed_nxt[sum_slot_r] = 1'b0;``
     - ppu_random_s5
     - not yet run
   * - M29
     - ``rtl/ppu/bz_ppu_lane.sv``
     - 47
     - wrong operator
     - ``sum_r      <= i_acc + i_bias;``
     - ``sum_r      <= i_acc - i_bias;``
     - ppu_random_s5
     - not yet run
   * - M30
     - ``rtl/seq/bz_seq_load.sv``
     - 320
     - wrong operator
     - ``group_r      <= group_r + 1'b1;``
     - ``group_r      <= group_r + 1'b0;``
     - seq_conv
     - not yet run
   * - M31
     - ``rtl/feed/bz_feed_pipe.sv``
     - 389
     - inverted condition
     - ``end else if (tail.read) begin``
     - ``end else if (!(tail.read)) begin``
     - feed_random
     - not yet run
   * - M32
     - ``rtl/ppu/bz_ppu_param.sv``
     - 99
     - inverted condition
     - ``if (M4_W'(group_r) >= m4_r) begin``
     - ``if (!(M4_W'(group_r) >= m4_r)) begin``
     - ppu_random_s5
     - not yet run
   * - M33
     - ``rtl/dma/bz_dma_wr_data.sv``
     - 211
     - wrong operator
     - ``assign limit = base + glb_size_t'((row_pos + ROW_POS_W'(GLB_WORD_BYTES - 1)) >> BEAT_W);``
     - ``assign limit = base + glb_size_t'((row_pos + ROW_POS_W'(GLB_WORD_BYTES + 1)) >> BEAT_W);``
     - dma_random_s1
     - not yet run
   * - M34
     - ``rtl/pe/bz_pe_ctrl.sv``
     - 110
     - stuck bit
     - ``running_r <= 1'b0;``
     - ``running_r <= 1'b1;``
     - pe_random_head
     - not yet run
   * - M35
     - ``rtl/seq/bz_seq_tile.sv``
     - 106
     - stuck bit
     - ``last_r      <= 1'b0;``
     - ``last_r      <= 1'b1;``
     - seq_conv
     - not yet run
   * - M36
     - ``rtl/cmd/bz_cmd.sv``
     - 422
     - stuck bit
     - ``err_pending_nxt = 1'b1;``
     - ``err_pending_nxt = 1'b0;``
     - cmd_full
     - not yet run
   * - M37
     - ``rtl/pe/bz_pe.sv``
     - 307
     - inverted condition
     - ``if (issue) begin``
     - ``if (!(issue)) begin``
     - pe_random_head
     - not yet run
   * - M38
     - ``rtl/cmd/bz_cmd_check_decode.sv``
     - 131
     - wrong reset value
     - ``a_reserved_ok   <= 1'b0;``
     - ``a_reserved_ok   <= 1'b1;``
     - cmd_full
     - not yet run
   * - M39
     - ``rtl/feed/bz_feed_pipe.sv``
     - 166
     - wrong operator
     - ``pending_r <= pending_r + FLIGHT_W'(issued_read) - FLIGHT_W'(fresh);``
     - ``pending_r <= pending_r - FLIGHT_W'(issued_read) - FLIGHT_W'(fresh);``
     - feed_random
     - not yet run
   * - M40
     - ``rtl/cmd/bz_cmd_age.sv``
     - 18
     - inverted condition
     - ``end else if (i_restart) begin``
     - ``end else if (!(i_restart)) begin``
     - cmd_full
     - not yet run
   * - M41
     - ``rtl/cmd/bz_cmd.sv``
     - 415
     - wrong operand
     - ``err_detail_nxt  = err_detail_r;``
     - ``err_detail_nxt = err_detail_nxt;``
     - cmd_full
     - not yet run
   * - M42
     - ``rtl/cmd/bz_cmd_fetch.sv``
     - 100
     - off by one
     - ``assign o_launch_ready = !req_valid_r && ((32'(outstanding_r) + 32'(queue_count)) < DEPTH);``
     - ``assign o_launch_ready = !req_valid_r && ((32'(outstanding_r) + 32'(queue_count)) <= DEPTH);``
     - cmd_full
     - not yet run
   * - M43
     - ``rtl/cmd/bz_cmd_check_decode.sv``
     - 271
     - stuck bit
     - ``c_bw <= 5'((b_p4_s_ce + 11'd3) >> 2);``
     - ``c_bw <= (5'((b_p4_s_ce + 11'd3) >> 2)) | 1'b1;``
     - cmd_full
     - not yet run
   * - M44
     - ``rtl/csr/bz_csr.sv``
     - 266
     - wrong reset value
     - ``pready_r        <= 1'b0;``
     - ``pready_r <= 1'b1;``
     - csr_full
     - not yet run
   * - M45
     - ``rtl/csr/bz_csr.sv``
     - 349
     - dropped statement
     - ``ring_log2_r  <= ring_log2_wr;``
     - ``;``
     - csr_full
     - not yet run
   * - M46
     - ``rtl/csr/bz_csr.sv``
     - 118
     - inverted condition
     - ``assign count_clear = write_done && (write_target_r == WR_CTRL) && i_apb_pwdata[CTRL_CNT_CLEAR];``
     - ``assign count_clear = write_done && (write_target_r != WR_CTRL) && i_apb_pwdata[CTRL_CNT_CLEAR];``
     - csr_full
     - not yet run
   * - M47
     - ``rtl/csr/bz_csr.sv``
     - 223
     - wrong operand
     - ``read_data = {14'd0, err_resp_r, err_detail_r, err_status_r};``
     - ``read_data = {14'd0, err_resp_r, err_detail_r, err_detail_r};``
     - csr_full
     - not yet run
   * - M48
     - ``rtl/csr/bz_csr.sv``
     - 309
     - off by one
     - ``if (ring_log2_wr < RING_LOG2_W'(RING_LOG2_MIN)) begin``
     - ``if (ring_log2_wr <= RING_LOG2_W'(RING_LOG2_MIN)) begin``
     - csr_full
     - not yet run
   * - M49
     - ``rtl/csr/bz_csr.sv``
     - 329
     - stuck bit
     - ``resume_r     <= 1'b0;``
     - ``resume_r <= 1'b1;``
     - csr_full
     - not yet run
   * - M50
     - ``rtl/csr/bz_csr.sv``
     - 270
     - wrong reset value
     - ``latch_pending_r <= 1'b0;``
     - ``latch_pending_r <= 1'b1;``
     - csr_full
     - not yet run
   * - M51
     - ``rtl/csr/bz_csr.sv``
     - 312
     - dropped statement
     - ``ring_log2_wr = RING_LOG2_W'(RING_LOG2_MAX);``
     - ``;``
     - csr_full
     - not yet run
   * - M52
     - ``rtl/dma/bz_dma_rbuf.sv``
     - 96
     - inverted condition
     - ``end else if (i_valid) begin``
     - ``end else if (!(i_valid)) begin``
     - dma_random_s1
     - not yet run
   * - M53
     - ``rtl/dma/bz_dma_wr.sv``
     - 399
     - wrong operand
     - ``assign w_source = wo_head.record ? recq_valid : (w_quiet || beat_valid);``
     - ``assign w_source = wo_head.record ? recq_valid : (w_quiet || w_quiet);``
     - dma_random_s1
     - not yet run
   * - M54
     - ``rtl/glb/bz_glb.sv``
     - 62
     - stuck bit
     - ``entry_valid_nxt = (entry_valid_r & ~entry_leave) | entry_push;``
     - ``entry_valid_nxt = 1'b0;``
     - glb_banks32
     - not yet run
   * - M55
     - ``rtl/glb/bz_glb.sv``
     - 260
     - wrong reset value
     - ``read_s2_r[p] <= 1'b0;``
     - ``read_s2_r[p] <= 1'b1;``
     - glb_banks32
     - not yet run
   * - M56
     - ``rtl/glb/bz_glb.sv``
     - 155
     - dropped statement
     - ``head_valid[p] = entry_valid_r[p*SLOTS+int'(head_r[p])];``
     - ``;``
     - glb_banks32
     - not yet run
   * - M57
     - ``rtl/glb/bz_glb.sv``
     - 156
     - inverted condition
     - ``head_free[p]  = head_valid[p] && !entry_waits[p*SLOTS+int'(head_r[p])];``
     - ``head_free[p] = head_valid[p] && entry_waits[p*SLOTS+int'(head_r[p])];``
     - glb_banks32
     - not yet run
   * - M58
     - ``rtl/glb/bz_glb.sv``
     - 72
     - wrong operand
     - ``entry_valid_r <= entry_valid_nxt;``
     - ``entry_valid_r <= entry_valid_r;``
     - glb_banks32
     - not yet run
   * - M59
     - ``rtl/glb/bz_glb.sv``
     - 264
     - stuck bit
     - ``read_s2_r[p] <= read_s1_r[p];``
     - ``read_s2_r[p] <= (read_s1_r[p]) | 1'b1;``
     - glb_banks32
     - not yet run
   * - M60
     - ``rtl/glb/bz_glb.sv``
     - 70
     - wrong reset value
     - ``ready_r       <= '1;``
     - ``ready_r <= '0;``
     - glb_banks32
     - not yet run
   * - M61
     - ``rtl/glb/bz_glb.sv``
     - 213
     - dropped statement
     - ``sel_addr  = '0;``
     - ``;``
     - glb_banks32
     - not yet run
   * - M62
     - ``rtl/feed/bz_feed_filter.sv``
     - 138
     - wrong state transition
     - ``FLT_CFG: state_nxt = FLT_MARK;``
     - ``FLT_CFG: state_nxt = FLT_DATA;``
     - feed_random
     - not yet run
   * - M63
     - ``rtl/feed/bz_feed_filter.sv``
     - 267
     - inverted condition
     - ``assign credit = free != '0 && (state_r == FLT_DATA ? room : quiet);``
     - ``assign credit = free != '0 && (state_r != FLT_DATA ? room : quiet);``
     - feed_random
     - not yet run
   * - M64
     - ``rtl/feed/bz_feed_ifmap.sv``
     - 294
     - wrong operand
     - ``assign last_word = word_r == (block_mode_r ? blocks_r : cmd.words) - 1'b1;``
     - ``assign last_word = word_r == (block_mode_r ? block_mode_r : cmd.words) - 1'b1;``
     - feed_random
     - not yet run
   * - M65
     - ``rtl/feed/bz_feed_pipe.sv``
     - 315
     - off by one
     - ``.i_waddr({2'b00, block_half_r, lane_word[lane]}),``
     - ``.i_waddr({2'b01, block_half_r, lane_word[lane]}),``
     - feed_random
     - not yet run
   * - M66
     - ``rtl/noc/bz_noc_row.sv``
     - 70
     - stuck bit
     - ``.i_ready(if_pop),``
     - ``.i_ready(1'b0),``
     - noc_mcast_4x4
     - not yet run
   * - M67
     - ``rtl/noc/bz_noc_psum_out.sv``
     - 110
     - wrong reset value
     - ``cur_words_r <= '0;``
     - ``cur_words_r <= '1;``
     - noc_psum_4x4
     - not yet run
   * - M68
     - ``rtl/noc/bz_noc_psum_in.sv``
     - 300
     - dropped statement
     - ``credit_full[col] = credit_r[col] == CREDIT_W'(COL_DEPTH);``
     - ``;``
     - noc_psum_4x4
     - not yet run
   * - M69
     - ``rtl/noc/bz_noc_row.sv``
     - 323
     - inverted condition
     - ``assign o_idle = !if_head_valid && !flt_head_valid;``
     - ``assign o_idle = !if_head_valid && flt_head_valid;``
     - noc_mcast_4x4
     - not yet run
   * - M70
     - ``rtl/noc/bz_noc_row.sv``
     - 206
     - wrong operand
     - ``assign o_pe_if_valid = if_fire ? if_target : '0;``
     - ``assign o_pe_if_valid = if_fire ? if_fire : '0;``
     - noc_mcast_4x4
     - not yet run
   * - M71
     - ``rtl/noc/bz_noc_row.sv``
     - 166
     - off by one
     - ``if (stride[2]) sum = sum + {out_row[IMG_W-3:0], 2'b00};``
     - ``if (stride[2]) sum = sum + {out_row[IMG_W-3:0], 2'b01};``
     - noc_mcast_4x4
     - not yet run
   * - M72
     - ``rtl/pe/bz_pe.sv``
     - 200
     - stuck bit
     - ``.i_cfg_valid    (cfg_count_r != '0),``
     - ``.i_cfg_valid    (1'b1),``
     - pe_random_head
     - not yet run
   * - M73
     - ``rtl/pe/bz_pe.sv``
     - 323
     - wrong reset value
     - ``ev_stall_r <= 1'b0;``
     - ``ev_stall_r <= 1'b1;``
     - pe_random_head
     - not yet run
   * - M74
     - ``rtl/pe/bz_pe_ifmap.sv``
     - 157
     - dropped statement
     - ``busy_r         <= 1'b0;``
     - ``;``
     - pe_random_head
     - not yet run
   * - M75
     - ``rtl/pe/bz_pe_ifmap.sv``
     - 86
     - inverted condition
     - ``assign finish = accept && left_halves_r == HALF_CNT_W'(1);``
     - ``assign finish = accept && left_halves_r != HALF_CNT_W'(1);``
     - pe_random_head
     - not yet run
   * - M76
     - ``rtl/arr/bz_arr.sv``
     - 54
     - wrong operand
     - ``assign o_col_psum_ready        = chain_ready[0];``
     - ``assign o_col_psum_ready = chain_ready[1];``
     - top_smoke
     - not yet run
   * - M77
     - ``rtl/arr/bz_arr_count.sv``
     - 32
     - off by one
     - ``levels = levels + 1;``
     - ``levels = levels + 2;``
     - arr_count_16
     - not yet run
   * - M78
     - ``rtl/arr/bz_arr.sv``
     - 52
     - stuck bit
     - ``assign chain_valid[0]          = i_col_psum_valid;``
     - ``assign chain_valid[0] = 1'b0;``
     - top_smoke
     - not yet run
   * - M79
     - ``rtl/arr/bz_arr_count.sv``
     - 70
     - wrong reset value
     - ``sum_r <= '0;``
     - ``sum_r <= '1;``
     - arr_count_16
     - not yet run
   * - M80
     - ``rtl/arr/bz_arr_count.sv``
     - 61
     - inverted condition
     - ``if (node * FAN_IN + leaf < BELOW) begin``
     - ``if (!(node * FAN_IN + leaf < BELOW)) begin``
     - arr_count_16
     - not yet run
   * - M81
     - ``rtl/arr/bz_arr_count.sv``
     - 62
     - wrong operand
     - ``sum_nxt[node] = sum_nxt[node] + below[node*FAN_IN+leaf];``
     - ``sum_nxt[node] = sum_r[node] + below[node*FAN_IN+leaf];``
     - arr_count_16
     - not yet run
   * - M82
     - ``rtl/arr/bz_arr.sv``
     - 80
     - stuck bit
     - ``.i_ifmap_valid  (i_row_ifmap_valid[row]),``
     - ``.i_ifmap_valid  (1'b0),``
     - top_smoke
     - not yet run
   * - M83
     - ``rtl/arr/bz_arr.sv``
     - 156
     - wrong reset value
     - ``out_bytes_r <= '0;``
     - ``out_bytes_r <= '1;``
     - top_smoke
     - not yet run
   * - M84
     - ``rtl/seq/bz_seq.sv``
     - 508
     - dropped statement
     - ``loads_done_r <= '0;``
     - ``;``
     - seq_conv
     - not yet run
   * - M85
     - ``rtl/seq/bz_seq_tile.sv``
     - 151
     - inverted condition
     - ``y_lo_r <= (h0_r > ROW_WIDTH'(i_pad_top)) ? h0_r - ROW_WIDTH'(i_pad_top) : '0;``
     - ``y_lo_r <= !((h0_r > ROW_WIDTH'(i_pad_top))) ? h0_r - ROW_WIDTH'(i_pad_top) : '0;``
     - seq_conv
     - not yet run
   * - M86
     - ``rtl/seq/bz_seq_load.sv``
     - 468
     - wrong operand
     - ``assign o_issue_counted = (start_floor == '0) && (o_fill_slots != '0);``
     - ``assign o_issue_counted = (start_floor == '0) && (start_floor != '0);``
     - seq_conv
     - not yet run
   * - M87
     - ``rtl/ppu/bz_ppu_intake.sv``
     - 209
     - off by one
     - ``assign before_last_x = cmd_r[sum_slot_r].f - IMG_W'(2);``
     - ``assign before_last_x = cmd_r[sum_slot_r].f - IMG_W'(3);``
     - ppu_random_s5
     - not yet run
   * - M88
     - ``rtl/ppu/bz_ppu.sv``
     - 254
     - stuck bit
     - ``assign entry = lane_y;``
     - ``assign entry = (lane_y) | 1'b1;``
     - ppu_random_s5
     - not yet run
   * - M89
     - ``rtl/ppu/bz_ppu_finish.sv``
     - 87
     - wrong reset value
     - ``write_ptr_r <= '0;``
     - ``write_ptr_r <= '1;``
     - ppu_random_s5
     - not yet run
   * - M90
     - ``rtl/lib/bz_slice.sv``
     - 40
     - dropped statement
     - ``valid_r <= valid_nxt;``
     - ``;``
     - lib_slice
     - not yet run
   * - M91
     - ``rtl/lib/bz_fifo_rf.sv``
     - 165
     - inverted condition
     - ``assign fetch   = !(push && raddr == wr_ptr_r);``
     - ``assign fetch = !(push && raddr != wr_ptr_r);``
     - lib_fifo_rf_d32
     - not yet run
   * - M92
     - ``rtl/lib/bz_rr_arb.sv``
     - 23
     - wrong operand
     - ``assign o_grant      = (masked_req != '0) ? masked_grant : plain_grant;``
     - ``assign o_grant = (masked_req != '0) ? masked_grant : masked_grant;``
     - lib_rr_arb_n5
     - not yet run
   * - M93
     - ``rtl/lib/bz_fifo_rf.sv``
     - 107
     - off by one
     - ``assign fetch = (stored_r != '0) && (32'(queue_count_r) + 32'(fetch_r) < 32'd2 + 32'(pop));``
     - ``assign fetch = (stored_r != '0) && (32'(queue_count_r) + 32'(fetch_r) < 32'd3 + 32'(pop));``
     - lib_fifo_rf_d32
     - not yet run
