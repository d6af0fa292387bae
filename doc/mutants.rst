Mutation testing
================

We check the tests by planting one-line faults in copies of the RTL. Every
row below is a deliberate test bug. The runner copies the tree, changes the
one line in the copy, builds the copy and runs tests against it. No row is a
switch, option or define of the product, and the shipped RTL never carries a
mutant.

Drawing
-------

``make mutants-draw`` (``scripts/mutants_draw.py``) tops every unit up to
eight rows and ``rtl/lib`` up to four. The operators come round in turn from
a fixed list:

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
``bz_dma_wr.sv`` gained a second condition). Rows M05, M63 and M93 left when
the error report of the DMA engines moved into ``bz_dma_report.sv``, the
filter stream of ``bz_feed_filter.sv`` got its return queue and
``bz_fifo_rf.sv`` got its one-entry output queue, and M96 to M98 were drawn in
their place. M07 left when the load realigner of ``bz_dma_rd_data.sv`` was
rewritten to take a shared beat in one cycle. The depthwise branch of ``bz_seq_build.sv`` added a
line with the same text as M25 nearer its recorded line, so M25 was moved by
hand back to the line of the wrapped pass on which the campaign had run it.

Running
-------

A mutant first runs its unit's own tests in the order that
``scripts/mutants.py`` lists them and stops at the first that fails. A
survivor then runs ``top_smoke``, ``top_random_small_s1`` and
``top_random_small_s2`` on the small top-level build, which contains every
unit. A test kills the mutant when it fails on its own checks, an assertion
or its cycle watchdog. A build error or a wall-clock time-out is no kill.
Lint warnings and Verilator's warning on combinational loops are turned off
in the copy, because a fault often leaves a signal unused or a dropped
default makes a loop, and the warning would stop the build before any test
ran.

The runner finds each row's old text at the line nearest its recorded line
and applies the fault there. It prints the rows whose line has moved, and
their Line column is then corrected by hand. A row whose text is gone is
reported and fails the run. The runner prints one verdict per row and never
edits this table, so the Result column holds the verdicts of the run described
under Results.

The Test column names the test that killed the row. For a waived row it
names a test that the mutant passed. A row that no existing test kills gets
a new test or an eqy proof in ``dv/eqy``, and the sections below the table
list both. At most two rows may be waived, each with its reason.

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
     - killed
   * - M02
     - ``rtl/ppu/bz_ppu_intake.sv``
     - 349
     - wrong reset value
     - ``ready_r    <= 1'b0;``
     - ``ready_r    <= 1'b1;``
     - ppu_random_s5
     - equivalent, proved by eqy
   * - M03
     - ``rtl/pe/bz_pe_chain.sv``
     - 188
     - inverted condition
     - ``if (send) begin``
     - ``if (!(send)) begin``
     - pe_random_head
     - killed
   * - M06
     - ``rtl/feed/bz_feed_ifmap.sv``
     - 151
     - inverted condition
     - ``if (!clear_n || cmd_pop) begin``
     - ``if (!(!clear_n || cmd_pop)) begin``
     - feed_random
     - killed
   * - M08
     - ``rtl/dma/bz_dma_wr.sv``
     - 210
     - stuck bit
     - ``aw_valid_r <= 1'b0;``
     - ``aw_valid_r <= 1'b1;``
     - dma_random_s1
     - killed
   * - M12
     - ``rtl/seq/bz_seq_pass.sv``
     - 210
     - inverted condition
     - ``if (i_mark_ready) begin``
     - ``if (!(i_mark_ready)) begin``
     - seq_conv
     - killed
   * - M16
     - ``rtl/seq/bz_seq_pass.sv``
     - 227
     - wrong operator
     - ``passes_r <= passes_r + 1'b1;``
     - ``passes_r <= passes_r + 1'b0;``
     - seq_conv
     - killed
   * - M17
     - ``rtl/cmd/bz_cmd_check_decode.sv``
     - 130
     - wrong reset value
     - ``a_is_fence      <= 1'b0;``
     - ``a_is_fence      <= 1'b1;``
     - cmd_full
     - equivalent, proved by eqy
   * - M19
     - ``rtl/cmd/bz_cmd_check.sv``
     - 453
     - stuck bit
     - ``overlap_free = 1'b0;``
     - ``overlap_free = 1'b1;``
     - cmd_full
     - killed
   * - M21
     - ``rtl/noc/bz_noc_row.sv``
     - 138
     - wrong operator
     - ``o_pe_cfg[col].tail    = pend_col_used[col] && pend_row_tail;``
     - ``o_pe_cfg[col].tail    = pend_col_used[col] || pend_row_tail;``
     - noc_mcast_4x4
     - killed
   * - M22
     - ``rtl/noc/bz_noc_psum_out.sv``
     - 161
     - off by one
     - ``assign pair_full[col] = count_r >= COUNT_W'(2);``
     - ``assign pair_full[col] = count_r > COUNT_W'(2);``
     - noc_psum_4x4
     - killed
   * - M23
     - ``rtl/feed/bz_feed_ifmap.sv``
     - 89
     - off by one
     - ``weave_log = 2'd0;``
     - ``weave_log = 2'd1;``
     - feed_random
     - killed
   * - M24
     - ``rtl/pe/bz_pe_weight.sv``
     - 155
     - stuck bit
     - ``busy_r       <= 1'b0;``
     - ``busy_r       <= 1'b1;``
     - pe_random_head
     - killed
   * - M25
     - ``rtl/seq/bz_seq_build.sv``
     - 385
     - wrong operator
     - ``low_hi_r <= IMG_W'(h0_r + eu_last_r + ROW_WIDTH'(r_max_r));``
     - ``low_hi_r <= IMG_W'(h0_r - eu_last_r + ROW_WIDTH'(r_max_r));``
     - seq_conv
     - killed
   * - M26
     - ``rtl/dma/bz_dma_wr.sv``
     - 470
     - wrong reset value
     - ``store_done_r <= 1'b0;``
     - ``store_done_r <= 1'b1;``
     - dma_random_s1
     - killed
   * - M27
     - ``rtl/dma/bz_dma_wr.sv``
     - 418
     - wrong operator
     - ``assign b_hs = i_axi_bvalid && o_axi_bready;``
     - ``assign b_hs = i_axi_bvalid || o_axi_bready;``
     - dma_random_s1
     - killed
   * - M28
     - ``rtl/ppu/bz_ppu_intake.sv``
     - 91
     - stuck bit
     - ``slot_summed_nxt[sum_slot_r] = 1'b1;``
     - ``slot_summed_nxt[sum_slot_r] = 1'b0;``
     - ppu_random_s5
     - killed
   * - M29
     - ``rtl/ppu/bz_ppu_lane.sv``
     - 47
     - wrong operator
     - ``sum_r      <= i_acc + i_bias;``
     - ``sum_r      <= i_acc - i_bias;``
     - ppu_random_s5
     - killed
   * - M30
     - ``rtl/seq/bz_seq_load.sv``
     - 330
     - wrong operator
     - ``group_r      <= group_r + 1'b1;``
     - ``group_r      <= group_r + 1'b0;``
     - seq_conv
     - killed
   * - M31
     - ``rtl/feed/bz_feed_pipe.sv``
     - 376
     - inverted condition
     - ``end else if (tail.read) begin``
     - ``end else if (!(tail.read)) begin``
     - feed_random
     - killed
   * - M32
     - ``rtl/ppu/bz_ppu_param.sv``
     - 99
     - inverted condition
     - ``if (M4_W'(group_r) >= m4_r) begin``
     - ``if (!(M4_W'(group_r) >= m4_r)) begin``
     - ppu_random_s5
     - killed
   * - M33
     - ``rtl/dma/bz_dma_wr_data.sv``
     - 216
     - wrong operator
     - ``assign limit = base + glb_size_t'((row_pos + ROW_POS_W'(GLB_WORD_BYTES - 1)) >> BEAT_W);``
     - ``assign limit = base + glb_size_t'((row_pos + ROW_POS_W'(GLB_WORD_BYTES + 1)) >> BEAT_W);``
     - dma_random_s1
     - killed
   * - M34
     - ``rtl/pe/bz_pe_ctrl.sv``
     - 110
     - stuck bit
     - ``running_r <= 1'b0;``
     - ``running_r <= 1'b1;``
     - pe_random_head
     - killed
   * - M35
     - ``rtl/seq/bz_seq_tile.sv``
     - 106
     - stuck bit
     - ``last_r      <= 1'b0;``
     - ``last_r      <= 1'b1;``
     - seq_conv
     - killed
   * - M36
     - ``rtl/cmd/bz_cmd.sv``
     - 422
     - stuck bit
     - ``err_pending_nxt = 1'b1;``
     - ``err_pending_nxt = 1'b0;``
     - cmd_full
     - killed
   * - M37
     - ``rtl/pe/bz_pe.sv``
     - 307
     - inverted condition
     - ``if (issue) begin``
     - ``if (!(issue)) begin``
     - pe_random_head
     - killed
   * - M38
     - ``rtl/cmd/bz_cmd_check_decode.sv``
     - 131
     - wrong reset value
     - ``a_reserved_ok   <= 1'b0;``
     - ``a_reserved_ok   <= 1'b1;``
     - cmd_full
     - equivalent, proved by eqy
   * - M39
     - ``rtl/feed/bz_feed_pipe.sv``
     - 162
     - wrong operator
     - ``pending_r <= pending_r + FLIGHT_W'(issued_read) - FLIGHT_W'(fresh);``
     - ``pending_r <= pending_r - FLIGHT_W'(issued_read) - FLIGHT_W'(fresh);``
     - feed_random
     - killed
   * - M40
     - ``rtl/cmd/bz_cmd_age.sv``
     - 18
     - inverted condition
     - ``end else if (i_restart) begin``
     - ``end else if (!(i_restart)) begin``
     - cmd_full
     - killed
   * - M41
     - ``rtl/cmd/bz_cmd.sv``
     - 415
     - wrong operand
     - ``err_detail_nxt  = err_detail_r;``
     - ``err_detail_nxt = err_detail_nxt;``
     - cmd_err_info
     - killed
   * - M42
     - ``rtl/cmd/bz_cmd_fetch.sv``
     - 100
     - off by one
     - ``assign o_launch_ready = !req_valid_r && ((32'(outstanding_r) + 32'(queue_count)) < DEPTH);``
     - ``assign o_launch_ready = !req_valid_r && ((32'(outstanding_r) + 32'(queue_count)) <= DEPTH);``
     - cmd_full
     - killed
   * - M43
     - ``rtl/cmd/bz_cmd_check_decode.sv``
     - 271
     - stuck bit
     - ``c_bw <= 5'((b_p4_s_ce + 11'd3) >> 2);``
     - ``c_bw <= (5'((b_p4_s_ce + 11'd3) >> 2)) | 1'b1;``
     - cmd_full
     - killed
   * - M44
     - ``rtl/csr/bz_csr.sv``
     - 266
     - wrong reset value
     - ``pready_r        <= 1'b0;``
     - ``pready_r <= 1'b1;``
     - csr_full
     - killed
   * - M45
     - ``rtl/csr/bz_csr.sv``
     - 349
     - dropped statement
     - ``ring_log2_r  <= ring_log2_wr;``
     - ``;``
     - csr_full
     - killed
   * - M46
     - ``rtl/csr/bz_csr.sv``
     - 118
     - inverted condition
     - ``assign count_clear = write_done && (write_target_r == WR_CTRL) && i_apb_pwdata[CTRL_CNT_CLEAR];``
     - ``assign count_clear = write_done && (write_target_r != WR_CTRL) && i_apb_pwdata[CTRL_CNT_CLEAR];``
     - csr_full
     - killed
   * - M47
     - ``rtl/csr/bz_csr.sv``
     - 223
     - wrong operand
     - ``read_data = {14'd0, err_resp_r, err_detail_r, err_status_r};``
     - ``read_data = {14'd0, err_resp_r, err_detail_r, err_detail_r};``
     - csr_full
     - killed
   * - M48
     - ``rtl/csr/bz_csr.sv``
     - 309
     - off by one
     - ``if (ring_log2_wr < RING_LOG2_W'(RING_LOG2_MIN)) begin``
     - ``if (ring_log2_wr <= RING_LOG2_W'(RING_LOG2_MIN)) begin``
     - csr_full
     - equivalent, proved by eqy
   * - M49
     - ``rtl/csr/bz_csr.sv``
     - 329
     - stuck bit
     - ``resume_r     <= 1'b0;``
     - ``resume_r <= 1'b1;``
     - csr_full
     - killed
   * - M50
     - ``rtl/csr/bz_csr.sv``
     - 270
     - wrong reset value
     - ``latch_pending_r <= 1'b0;``
     - ``latch_pending_r <= 1'b1;``
     - csr_full
     - equivalent, proved by eqy
   * - M51
     - ``rtl/csr/bz_csr.sv``
     - 312
     - dropped statement
     - ``ring_log2_wr = RING_LOG2_W'(RING_LOG2_MAX);``
     - ``;``
     - csr_full
     - killed
   * - M52
     - ``rtl/dma/bz_dma_rbuf.sv``
     - 98
     - inverted condition
     - ``end else if (i_valid) begin``
     - ``end else if (!(i_valid)) begin``
     - dma_random_s1
     - killed
   * - M53
     - ``rtl/dma/bz_dma_wr.sv``
     - 363
     - wrong operand
     - ``assign w_source = wo_head.record ? recq_valid : (w_quiet || beat_valid);``
     - ``assign w_source = wo_head.record ? recq_valid : (w_quiet || w_quiet);``
     - dma_random_s1
     - killed
   * - M54
     - ``rtl/glb/bz_glb.sv``
     - 62
     - stuck bit
     - ``entry_valid_nxt = (entry_valid_r & ~entry_leave) | entry_push;``
     - ``entry_valid_nxt = 1'b0;``
     - glb_banks32
     - killed
   * - M55
     - ``rtl/glb/bz_glb.sv``
     - 260
     - wrong reset value
     - ``read_s2_r[p] <= 1'b0;``
     - ``read_s2_r[p] <= 1'b1;``
     - glb_banks32
     - killed
   * - M56
     - ``rtl/glb/bz_glb.sv``
     - 155
     - dropped statement
     - ``head_valid[p] = entry_valid_r[p*SLOTS+int'(head_r[p])];``
     - ``;``
     - glb_banks32
     - killed
   * - M57
     - ``rtl/glb/bz_glb.sv``
     - 156
     - inverted condition
     - ``head_free[p]  = head_valid[p] && !entry_waits[p*SLOTS+int'(head_r[p])];``
     - ``head_free[p] = head_valid[p] && entry_waits[p*SLOTS+int'(head_r[p])];``
     - glb_banks32
     - killed
   * - M58
     - ``rtl/glb/bz_glb.sv``
     - 72
     - wrong operand
     - ``entry_valid_r <= entry_valid_nxt;``
     - ``entry_valid_r <= entry_valid_r;``
     - glb_banks32
     - killed
   * - M59
     - ``rtl/glb/bz_glb.sv``
     - 264
     - stuck bit
     - ``read_s2_r[p] <= read_s1_r[p];``
     - ``read_s2_r[p] <= (read_s1_r[p]) | 1'b1;``
     - glb_banks32
     - killed
   * - M60
     - ``rtl/glb/bz_glb.sv``
     - 70
     - wrong reset value
     - ``ready_r       <= '1;``
     - ``ready_r <= '0;``
     - glb_banks32
     - killed
   * - M61
     - ``rtl/glb/bz_glb.sv``
     - 213
     - dropped statement
     - ``sel_addr  = '0;``
     - ``;``
     - glb_banks32
     - killed
   * - M62
     - ``rtl/feed/bz_feed_filter.sv``
     - 143
     - wrong state transition
     - ``FLT_CFG: state_nxt = FLT_MARK;``
     - ``FLT_CFG: state_nxt = FLT_DATA;``
     - feed_random
     - killed
   * - M64
     - ``rtl/feed/bz_feed_ifmap.sv``
     - 296
     - wrong operand
     - ``assign last_word = word_r == (block_mode_r ? blocks_r : cmd.words) - 1'b1;``
     - ``assign last_word = word_r == (block_mode_r ? block_mode_r : cmd.words) - 1'b1;``
     - feed_random
     - killed
   * - M65
     - ``rtl/feed/bz_feed_pipe.sv``
     - 304
     - off by one
     - ``.i_waddr({2'b00, block_half_r, lane_word[lane]}),``
     - ``.i_waddr({2'b01, block_half_r, lane_word[lane]}),``
     - feed_random
     - killed
   * - M66
     - ``rtl/noc/bz_noc_row.sv``
     - 70
     - stuck bit
     - ``.i_ready(if_pop),``
     - ``.i_ready(1'b0),``
     - noc_mcast_4x4
     - killed
   * - M67
     - ``rtl/noc/bz_noc_psum_out.sv``
     - 110
     - wrong reset value
     - ``cur_words_r <= '0;``
     - ``cur_words_r <= '1;``
     - noc_psum_4x4
     - equivalent, proved by eqy
   * - M68
     - ``rtl/noc/bz_noc_psum_in.sv``
     - 300
     - dropped statement
     - ``credit_full[col] = credit_r[col] == CREDIT_W'(COL_DEPTH);``
     - ``;``
     - noc_psum_in_idle
     - killed
   * - M69
     - ``rtl/noc/bz_noc_row.sv``
     - 323
     - inverted condition
     - ``assign o_idle = !if_head_valid && !flt_head_valid;``
     - ``assign o_idle = !if_head_valid && flt_head_valid;``
     - noc_mcast_4x4
     - killed
   * - M70
     - ``rtl/noc/bz_noc_row.sv``
     - 206
     - wrong operand
     - ``assign o_pe_if_valid = if_fire ? if_target : '0;``
     - ``assign o_pe_if_valid = if_fire ? if_fire : '0;``
     - noc_mcast_4x4
     - killed
   * - M71
     - ``rtl/noc/bz_noc_row.sv``
     - 166
     - off by one
     - ``if (stride[2]) sum = sum + {out_row[IMG_W-3:0], 2'b00};``
     - ``if (stride[2]) sum = sum + {out_row[IMG_W-3:0], 2'b01};``
     - noc_mcast_4x4
     - killed
   * - M72
     - ``rtl/pe/bz_pe.sv``
     - 200
     - stuck bit
     - ``.i_cfg_valid    (cfg_count_r != '0),``
     - ``.i_cfg_valid    (1'b1),``
     - pe_random_head
     - killed
   * - M73
     - ``rtl/pe/bz_pe.sv``
     - 323
     - wrong reset value
     - ``ev_stall_r <= 1'b0;``
     - ``ev_stall_r <= 1'b1;``
     - pe_stall
     - killed
   * - M74
     - ``rtl/pe/bz_pe_ifmap.sv``
     - 157
     - dropped statement
     - ``busy_r         <= 1'b0;``
     - ``;``
     - pe_interrupt
     - killed
   * - M75
     - ``rtl/pe/bz_pe_ifmap.sv``
     - 86
     - inverted condition
     - ``assign finish = accept && left_halves_r == HALF_CNT_W'(1);``
     - ``assign finish = accept && left_halves_r != HALF_CNT_W'(1);``
     - pe_random_head
     - killed
   * - M76
     - ``rtl/arr/bz_arr.sv``
     - 54
     - wrong operand
     - ``assign o_col_psum_ready        = chain_ready[0];``
     - ``assign o_col_psum_ready = chain_ready[1];``
     - top_random_small_s1
     - killed
   * - M77
     - ``rtl/arr/bz_arr_count.sv``
     - 32
     - off by one
     - ``levels = levels + 1;``
     - ``levels = levels + 2;``
     - arr_count_16
     - killed
   * - M78
     - ``rtl/arr/bz_arr.sv``
     - 52
     - stuck bit
     - ``assign chain_valid[0]          = i_col_psum_valid;``
     - ``assign chain_valid[0] = 1'b0;``
     - top_random_small_s1
     - killed
   * - M79
     - ``rtl/arr/bz_arr_count.sv``
     - 70
     - wrong reset value
     - ``sum_r <= '0;``
     - ``sum_r <= '1;``
     - arr_count_idle
     - killed
   * - M80
     - ``rtl/arr/bz_arr_count.sv``
     - 61
     - inverted condition
     - ``if (node * FAN_IN + leaf < BELOW) begin``
     - ``if (!(node * FAN_IN + leaf < BELOW)) begin``
     - arr_count_16
     - killed
   * - M81
     - ``rtl/arr/bz_arr_count.sv``
     - 62
     - wrong operand
     - ``sum_nxt[node] = sum_nxt[node] + below[node*FAN_IN+leaf];``
     - ``sum_nxt[node] = sum_r[node] + below[node*FAN_IN+leaf];``
     - arr_count_16
     - killed
   * - M82
     - ``rtl/arr/bz_arr.sv``
     - 80
     - stuck bit
     - ``.i_ifmap_valid  (i_row_ifmap_valid[row]),``
     - ``.i_ifmap_valid  (1'b0),``
     - top_smoke
     - killed
   * - M83
     - ``rtl/arr/bz_arr.sv``
     - 156
     - wrong reset value
     - ``out_bytes_r <= '0;``
     - ``out_bytes_r <= '1;``
     - arr_reset
     - killed
   * - M84
     - ``rtl/seq/bz_seq.sv``
     - 587
     - dropped statement
     - ``loads_done_r <= '0;``
     - ``;``
     - seq_conv
     - killed
   * - M85
     - ``rtl/seq/bz_seq_tile.sv``
     - 151
     - inverted condition
     - ``y_lo_r <= (h0_r > ROW_WIDTH'(i_pad_top)) ? h0_r - ROW_WIDTH'(i_pad_top) : '0;``
     - ``y_lo_r <= !((h0_r > ROW_WIDTH'(i_pad_top))) ? h0_r - ROW_WIDTH'(i_pad_top) : '0;``
     - seq_conv
     - killed
   * - M86
     - ``rtl/seq/bz_seq_load.sv``
     - 454
     - wrong operand
     - ``assign o_issue_counted = (start_floor == '0) && (o_fill_slots != '0);``
     - ``assign o_issue_counted = (start_floor == '0) && (start_floor != '0);``
     - top_random_small_s1
     - killed
   * - M87
     - ``rtl/ppu/bz_ppu_intake.sv``
     - 209
     - off by one
     - ``assign before_last_x = cmd_r[sum_slot_r].f - IMG_W'(2);``
     - ``assign before_last_x = cmd_r[sum_slot_r].f - IMG_W'(3);``
     - ppu_random_s5
     - killed
   * - M88
     - ``rtl/ppu/bz_ppu.sv``
     - 256
     - stuck bit
     - ``assign entry = lane_y;``
     - ``assign entry = (lane_y) | 1'b1;``
     - ppu_random_s5
     - killed
   * - M89
     - ``rtl/ppu/bz_ppu_finish.sv``
     - 94
     - wrong reset value
     - ``write_ptr_r <= '0;``
     - ``write_ptr_r <= '1;``
     - ppu_random_s5
     - killed
   * - M90
     - ``rtl/lib/bz_slice.sv``
     - 40
     - dropped statement
     - ``valid_r <= valid_nxt;``
     - ``;``
     - lib_slice
     - killed
   * - M91
     - ``rtl/lib/bz_fifo_rf.sv``
     - 188
     - inverted condition
     - ``assign fetch   = !(push && raddr == wr_ptr_r);``
     - ``assign fetch = !(push && raddr != wr_ptr_r);``
     - lib_fifo_rf_head_d16
     - killed
   * - M92
     - ``rtl/lib/bz_rr_arb.sv``
     - 23
     - wrong operand
     - ``assign o_grant      = (masked_req != '0) ? masked_grant : plain_grant;``
     - ``assign o_grant = (masked_req != '0) ? masked_grant : masked_grant;``
     - lib_rr_arb_n5
     - killed
   * - M96
     - ``rtl/dma/bz_dma_rd.sv``
     - 195
     - inverted condition
     - ``end else if (ar_hs) begin``
     - ``end else if (!(ar_hs)) begin``
     - dma_random_s1
     - killed
   * - M97
     - ``rtl/feed/bz_feed_ifmap.sv``
     - 298
     - wrong operand
     - ``assign block_count = last_word ? last_count_r : COUNT_W'(1) << weave_log;``
     - ``assign block_count = last_word ? last_word : COUNT_W'(1) << weave_log;``
     - feed_random
     - killed
   * - M98
     - ``rtl/lib/bz_fifo_rf.sv``
     - 184
     - off by one
     - ``assign o_valid = HEADS'(count_r > COUNT_WIDTH'(fresh_r));``
     - ``assign o_valid = HEADS'(count_r >= COUNT_WIDTH'(fresh_r));``
     - lib_fifo_rf_head_d16
     - killed
   * - M99
     - ``rtl/dma/bz_dma_piece.sv``
     - 151
     - inverted condition
     - ``end else if (load) begin``
     - ``end else if (!(load)) begin``
     - dma_random_s1
     - killed

Results
-------

``make mutants-all MUTANT_JOBS=2`` ran once on this tree as one complete
run, after the tests that it reads as baselines had been run alone. It took
53 minutes on a shared, heavily loaded machine. The Result column holds its
verdicts, and every killed row was killed by the test in its Test column.
The six proofs took between 69 and 585 seconds each.

.. list-table::
   :header-rows: 1

   * - Result
     - Rows
   * - killed by the unit's own tests
     - 74
   * - killed by a top-level test on the small build (M76, M78, M82, M86)
     - 4
   * - equivalent, proved by eqy
     - 6
   * - waived
     - 0
   * - total
     - 84

The tallies are those of the table as it stands. The complete run found 73
rows killed by unit tests (M07 among them), 4 by top-level tests, 6 proved
equivalent and M77 waived. Since then M07 left with its line, M99 was drawn
in its place and killed by ``dma_random_s1`` in a run of its own, and M77 was
killed by ``arr_count_16`` in a run of its own (below).

The complete run was made on the RTL before this release's changes to
``bz_dma`` and ``bz_seq``. On the final RTL the CI share (59 rows, the
sequencer rows among them) killed every row in a clean-checkout run of
``.ci/run``, and the DMA rows killed by DMA tests (M08, M26, M27, M33, M52,
M53, M96 and M99) were run again against the final DMA bench and killed. The
other rows killed by top-level tests and the proofs were not run again.

Every unit has eight rows and ``rtl/lib`` has four. In an earlier campaign
M61 did not build, because its dropped default made a combinational loop
that Verilator rejects, and it was killed once the copies waived that
warning. That campaign was split into several partial runs, and the proofs
of M17, M38 and M67 did not finish in it.

Latency of the event adder tree
-------------------------------

M77 adds a level to the event adder tree of ``bz_arr_count``, so the
``MACS``, ``RF``, ``ARRAY`` and ``STALL_PE`` increments of the array reach
``bz_csr`` one cycle later in the reduced build and three cycles later in
the 16x16 array, with the same values. The interface note ("Counters") does
not say within how many cycles a counter read must reflect an event, and a
top-level test can compare counters only at an idle point, so no top-level
test can see the row. The unit's own contract does fix the lag: a tree of
``n`` inputs has ceil(log4 ``n``) levels and lags its events by that many
cycles (``noc.rst``, "Array"). The unit now ends with assertions that check
its sum against the plain sum of its inputs that many cycles earlier, and
``arr_count_16`` fails on M77 in its first checked cycle. The row was waived
in the complete run of the Results section and was killed in a run of its own
(``scripts/mutants.py --ids M77``) after the assertions were added.

New tests
---------

Most new tests run an existing bench with one concurrent assertion bound
into the unit. The assertions follow from the interface note.

.. list-table::
   :header-rows: 1

   * - Test
     - Row
     - Assertion
   * - ``cmd_err_info``
     - M41
     - the error detail and response in the command unit's status are zero
       while its error status is zero (``ERR_INFO`` resets to zero, and an
       error report sets all its fields)
   * - ``pe_stall``
     - M73
     - a PE reports no stall before it has taken a pass configuration
       (``STALL_PE`` counts only PEs in use)
   * - ``arr_count_idle``
     - M79
     - the event sum of the adder tree stays zero until an event arrives
   * - ``noc_psum_in_idle``
     - M68
     - the psum-in engine is not idle while a column head offers a word

M68 leaves ``credit_full`` unassigned. It held all ones in the runs of the
copy, because ``noc_psum_4x4`` still saw the NoC idle at its end, so the idle
output of ``bz_noc_psum_in`` ignored the credits that
are out. A check that the engine is idle from reset until its first command
cannot see this, because the credits are all back before that command. The
fault shows only after the last read of a command has been issued, while a
column head still holds words that the array has not taken, and the psum
bench reaches that state.

``arr_reset`` is a bench of its own (``tb_bz_arr_reset`` at two rows and two
columns), because no unit bench contains ``bz_arr``. It resets the array four
times and keeps every input idle for 40 cycles after each reset, with random
column ready and flush. No word enters the array, so the bench expects no
column output and zero in every field of the counter increments from the
first rising edge out of reset, and it checks them on every cycle. M83 fails
it in the first cycle after each reset with an ``ARRAY`` increment of 65,535.

Equivalence proofs
------------------

A row that no test kills counts as equivalent only when eqy proves it
against the unchanged RTL. The runner writes a harness around the unit named
in the row's ``dv/eqy`` file. The harness holds the unit in reset in its
first cycle and shows the outputs only after that, so both copies start from
reset and no proof rests on initial values. Gold and gate are read with
``read_slang`` from the unchanged and the mutated tree and flattened. Every
net is matched by name, except the mutated register and the nets that carry
its value before it is used, which the file lists. The file then collects
the mutated register, the control that decides when it is read and every
other name of those nets into one partition. A net left out enters that
partition as a free input, and the proof then fails on a state that reset
never reaches. Each partition is proved by temporal induction
(``sat -tempinduct``, the depth in the file is only the longest induction
tried), and a partition that the induction leaves open goes to ``abc pdr``.
Both are unbounded proofs.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit compared
     - Why the fault is not seen
     - Result
   * - M02
     - ``bz_ppu_intake``
     - the ready differs only in the cycle after a reset or flush, when the
       psum slice that it drives is empty
     - proved
   * - M48
     - ``bz_csr``
     - the clamp gives the minimum when the written field equals it, as the
       unchanged line does
     - proved
   * - M50
     - ``bz_csr``
     - a load of the upper counter half in the first cycle after reset reads
       snapshot registers that the same reset has cleared
     - proved
   * - M17, M38
     - ``bz_cmd_check``
     - the check loads both decode registers in ``CHK_DEC_A``, three cycles
       before ``CHK_RULES`` reads them, and a cancel returns to
       ``CHK_IDLE``, which reads neither
     - proved, every partition by induction
   * - M67
     - ``bz_noc_psum_out`` (four columns)
     - until a command loads the word count, no command is open, every
       column buffer is empty and no column is ready, and a flush returns to
       that state
     - proved, the column control by ``abc pdr``

M17 and M38 sit in ``bz_cmd_check_decode``, whose decode word shows both
registers from reset until the first ``CHK_DEC_A``. The smallest unit in
which they are hidden is therefore ``bz_cmd_check``, which sequences the
decode steps. M67 is proved with four columns, the width of the reduced
build. The argument holds for any column count, but the 16-column unit has
not been run through eqy. To see that the M67 file can fail, it was also run
against a copy whose command load adds one to the word count, and
``abc pdr`` found the column control not equivalent.

CI share
--------

``make mutants`` runs in CI after ``make test`` and reuses its builds and
verdicts. It runs the rows of every unit except ``bz_dma`` and ``bz_noc``
that a unit test killed, each against that test only, and fails when one of
them survives or when a row's text is gone. These are 59 rows. The rows
killed by top-level tests, the equivalence proofs and the
``bz_dma`` and ``bz_noc`` rows run in ``make mutants-all`` alone. The DMA and
NoC rows stay out because each rebuilds most of its bench. In the earlier
campaign their killing tests took 1,974 and 719 seconds, against 3,034
seconds for the 57 CI rows of that time, all measured on the loaded machine.
``make mutants MUTANT_JOBS=2`` killed all 58 rows in 16 minutes on the same
kind of load, after the 16 tests that it reads as baselines had been run
alone. CI runs it with four jobs.

Deliberate faults of the formal proofs
--------------------------------------

Each formal proof also gets one deliberate fault of its own, planted in a
copy of ``rtl/`` like the rows above. The fault must make the proof's
assertions fail. ``make formal-mutant-<name>`` applies it from
``dv/formal/mutants.txt`` and runs the proof's assertions as BMC from reset to
a depth of 16, so that a caught fault comes with a trace rather than a failed
induction step. ``make formal-mutants`` runs all of them.

.. list-table::
   :header-rows: 1

   * - Name
     - File
     - Line
     - Old text
     - New text
     - Proof
     - Result
   * - glb_order_read
     - ``rtl/glb/bz_glb.sv``
     - 123
     - ``(i_req[e/SLOTS].we || entry_we_r[o])``
     - ``(i_req[e/SLOTS].we && entry_we_r[o])``
     - ``formal-glb-order``
     - caught, the second request is granted first
   * - glb_fixed_priority
     - ``rtl/glb/bz_glb.sv``
     - 184
     - ``.i_accept   (|bank_req[b]),``
     - ``.i_accept   (1'b0),``
     - ``formal-glb-age``
     - caught, a bank with a request accepts no grant, so its pointer never
       moves
   * - glb_arb_keeps_winner
     - ``rtl/lib/bz_rr_arb.sv``
     - 37
     - ``mask_r <= ~(o_grant | (o_grant - 1'b1));``
     - ``mask_r <= ~(o_grant - 1'b1);``
     - ``formal-glb-arb``
     - caught, the pointer stays on the winner, and a held request falls
       behind more grants than the bound allows
   * - glb_wait_kept
     - ``rtl/glb/bz_glb.sv``
     - 130
     - ``end else if (entry_leave[o]) begin``
     - ``end else if (1'b0) begin``
     - ``formal-glb-age``
     - caught, a head keeps waiting for a granted entry, and no request
       ahead of the tracked one asks its arbiter
   * - noc_dw_group
     - ``rtl/noc/bz_noc_row.sv``
     - 196
     - ``assign row_match = dw_r || group_r == if_head.row_tag;``
     - ``assign row_match = group_r == if_head.row_tag;``
     - ``formal-noc-row_ifmap``
     - caught, a depthwise word is dropped while a later word is delivered
   * - noc_sent_lost
     - ``rtl/noc/bz_noc.sv``
     - 123
     - ``filter_sent_r <= filter_sent_r | (filter_offer & i_row_filter_ready);``
     - ``filter_sent_r <= filter_offer & i_row_filter_ready;``
     - ``formal-noc-global_filter``
     - caught, the row takes one word twice
   * - dma_rd_error_forgotten
     - ``rtl/dma/bz_dma_rd_data.sv``
     - 279
     - ``assign failed = (failed_r && !plan_r.cmd_first) || i_beat_err;``
     - ``assign failed = i_beat_err;``
     - ``formal-dma-read``
     - caught, the beat after an error beat of its load is written to the
       GLB
   * - dma_wr_word_kept
     - ``rtl/dma/bz_dma_wr_data.sv``
     - 383
     - ``(fill_end >= (BEAT_W + 1)'(AXI_STRB_W))``
     - ``(fill_end > (BEAT_W + 1)'(AXI_STRB_W))``
     - ``formal-dma-write``
     - caught, the realigner keeps a finished word, so a tracked word leaves
       twice and out of its place
