Mutation testing
================

We measure the tests by planting one-line faults in copies of the RTL. Every
row of the table below is a deliberate test bug, applied only to a copy. No
row is a switch, option or define of the product, and the shipped RTL never
carries a mutant.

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

Each row's line is drawn with ``shuf`` on the seed ``bozcaada-mutants``
among the unit's lines of one class that the operator applies to. The
classes alternate, so half of each unit's rows are control logic
(conditions, states, handshakes, counters and pointers) and half datapath.
Declarations, assertions and reset conditions are never drawn. A fault is
kept only when slang still elaborates the design with it, and the next line
is drawn otherwise. The rows up to M39 come from an earlier draw whose
``wrong operator`` rows swap one binary operator.

M100 to M108 were not drawn. We wrote them by hand for logic added after
the last draw (the registered idle of ``bz_arr``, the abort cut of
``bz_cmd`` and ``bz_dma``, the ``BUSY`` of a ``RESUME`` and the address
FIFO of ``bz_cmd_fetch``), one row for each slip that the change could
easily have carried: a dropped term, an operand from the wrong state, or a
signal one cycle early or late. They use the operators of the list.
M109 to M116 were written the same way for the output register of
``bz_noc_row``, covering its per-PE flags, the hold of loads and markers,
the beat count, the committed configuration and the idle output. M117 to
M119 cover the registered flush of ``bz_arr``: a row left out of the row
flush flops, the second-stage copy of the flush taken from the port, and
the idle flop following the port's flush instead of its registered copy.

A draw only adds rows, with new Ids. A row leaves the table only when its
copy does not build or its line is gone from the RTL, so the Ids have gaps.

Running
-------

``make mutants-all`` (``scripts/mutants.py``) finds each row's old text at
the line nearest its recorded line, writes the new text over it in a copy of
the tree, builds the copy and runs tests on it. Where a file holds the same
text twice (M25), the recorded line decides which one is changed. A row
whose text is gone fails the run, and a row whose line has moved is printed
so that its Line column can be corrected by hand. The runner never edits
the table.

A mutant first runs its unit's own tests, in the order that the runner
lists them, up to the first that fails. A survivor then runs ``top_smoke``,
``top_random_small_s1`` and ``top_random_small_s2`` on the small top-level
build, which contains every unit. A test kills the mutant when it fails on
its own checks, an assertion or its cycle watchdog. A build error or a
wall-clock time-out is no kill. Lint warnings and Verilator's combinational
loop warning are turned off in the copy, because a fault often leaves a
signal unused or makes a loop through a dropped default, and the warning
would stop the build before any test ran.

A row that no test kills gets a new test or an ``eqy`` proof in ``dv/eqy``
(below). At most two rows may be waived, each with its reason. The Test
column names the test that killed the row. For a row proved equivalent it
names the unit's first test.

``make mutants`` is the CI share. It runs after ``make test``, reuses its
builds and verdicts, and runs every row of a unit other than ``bz_dma`` and
``bz_noc`` that a unit test killed, against that test only. These are 71
rows. It fails when one of them survives or a row's text is gone. The DMA
and NoC rows stay out of CI because each rebuilds most of its bench. The
rows killed by top-level tests and the equivalence proofs also run only in
``make mutants-all``.

Rows
----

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
     - 419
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
     - 101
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
     - 434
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
     - 427
     - wrong operand
     - ``err_detail_nxt  = err_detail_r;``
     - ``err_detail_nxt = err_detail_nxt;``
     - cmd_err_info
     - killed
   * - M42
     - ``rtl/cmd/bz_cmd_fetch.sv``
     - 122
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
     - 100
     - inverted condition
     - ``end else if (i_valid) begin``
     - ``end else if (!(i_valid)) begin``
     - dma_random_s1
     - killed
   * - M53
     - ``rtl/dma/bz_dma_wr.sv``
     - 364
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
     - noc_row_4x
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
   * - M71
     - ``rtl/noc/bz_noc_row.sv``
     - 164
     - off by one
     - ``if (stride[2]) sum = sum + {out_row[IMG_W-3:0], 2'b00};``
     - ``if (stride[2]) sum = sum + {out_row[IMG_W-3:0], 2'b01};``
     - noc_row_4x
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
     - arr_idle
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
     - arr_idle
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
     - 97
     - stuck bit
     - ``.i_ifmap_valid  (i_row_ifmap_valid[row]),``
     - ``.i_ifmap_valid  (1'b0),``
     - top_smoke
     - killed
   * - M83
     - ``rtl/arr/bz_arr.sv``
     - 173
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
   * - M100
     - ``rtl/arr/bz_arr.sv``
     - 253
     - stuck bit
     - ``(cleared_r || (pe_idle_r == '1 && row_idle_r == '1 && !work_in_r)));``
     - ``(cleared_r || (pe_idle_r == '1 && row_idle_r == '1 && 1'b1)));``
     - arr_idle
     - killed
   * - M101
     - ``rtl/arr/bz_arr.sv``
     - 252
     - stuck bit
     - ``assign idle_nxt = flush_r || (!work_in &&``
     - ``assign idle_nxt = 1'b0 || (!work_in &&``
     - arr_idle
     - killed
   * - M102
     - ``rtl/cmd/bz_cmd.sv``
     - 231
     - wrong operand
     - ``assign dma_err_taken = i_dma_err_valid && (ctl_r inside {CTL_RUN, CTL_ABORT});``
     - ``assign dma_err_taken = i_dma_err_valid && (ctl_r inside {CTL_RUN, CTL_FLUSH});``
     - cmd_full
     - killed
   * - M103
     - ``rtl/cmd/bz_cmd.sv``
     - 440
     - wrong operand
     - ``err_addr_nxt    = resp_addr;``
     - ``err_addr_nxt = o_desc_req_addr;``
     - cmd_full
     - killed
   * - M104
     - ``rtl/cmd/bz_cmd.sv``
     - 597
     - stuck bit
     - ``busy_r <= !halt_now && ((count != '0) || fetch_launch || resume_fetch || !fetch_quiet``
     - ``busy_r <= !halt_now && ((count != '0) || fetch_launch || 1'b0 || !fetch_quiet``
     - cmd_full
     - killed
   * - M105
     - ``rtl/cmd/bz_cmd.sv``
     - 608
     - off by one
     - ``assign o_abort = abort_now || (ctl_r == CTL_ABORT);``
     - ``assign o_abort = ctl_r == CTL_ABORT;``
     - cmd_full
     - killed
   * - M106
     - ``rtl/cmd/bz_cmd_fetch.sv``
     - 116
     - wrong operand
     - ``.i_ready(i_desc_valid),``
     - ``.i_ready(push),``
     - cmd_full
     - killed
   * - M107
     - ``rtl/dma/bz_dma.sv``
     - 260
     - off by one
     - ``assign rd_push = rd_err_valid && !abort_r;``
     - ``assign rd_push = rd_err_valid && !i_abort;``
     - dma_random_s1
     - killed
   * - M108
     - ``rtl/dma/bz_dma.sv``
     - 261
     - stuck bit
     - ``assign wr_push = wr_err_valid && !abort_r;``
     - ``assign wr_push = wr_err_valid && 1'b1;``
     - dma_random_s1
     - killed
   * - M109
     - ``rtl/noc/bz_noc_row.sv``
     - 371
     - wrong operand
     - ``flt_flag_r  <= flt_load ? flt_target : flt_flag_r & ~i_pe_flt_ready;``
     - ``flt_flag_r <= flt_load ? flt_target : flt_flag_r & ~i_pe_fcfg_ready;``
     - noc_row_4x
     - killed
   * - M110
     - ``rtl/noc/bz_noc_row.sv``
     - 232
     - stuck bit
     - ``assign if_load = if_data && if_target != '0 && !if_held;``
     - ``assign if_load = if_data && if_target != '0 && 1'b1;``
     - noc_row_4x
     - killed
   * - M111
     - ``rtl/noc/bz_noc_row.sv``
     - 231
     - wrong operand
     - ``assign if_mark = if_head_valid && if_head.kind == NOC_MARK && !if_held;``
     - ``assign if_mark = if_head_valid && if_head.kind == NOC_MARK && (cfg_flag_r & ~i_pe_cfg_ready) == '0;``
     - noc_row_4x
     - killed
   * - M112
     - ``rtl/noc/bz_noc_row.sv``
     - 394
     - stuck bit
     - ``&& {cfg_flag_r, if_flag_r, fcfg_flag_r, flt_flag_r} == '0;``
     - ``&& {ARRAY_COLS'(0), if_flag_r, fcfg_flag_r, flt_flag_r} == '0;``
     - noc_row_4x
     - killed
   * - M113
     - ``rtl/noc/bz_noc_row.sv``
     - 362
     - off by one
     - ``assign flt_last_beat = flt_beat_r == BEAT_IDX_W'(BEATS - 1);``
     - ``assign flt_last_beat = flt_beat_r == BEAT_IDX_W'(BEATS - 2);``
     - noc_row_4x
     - killed
   * - M114
     - ``rtl/noc/bz_noc_row.sv``
     - 183
     - wrong operand
     - ``through_r <= pend_through;``
     - ``through_r <= pend_tail;``
     - noc_row_4x
     - killed
   * - M115
     - ``rtl/noc/bz_noc_row.sv``
     - 357
     - stuck bit
     - ``assign flt_kept = {fcfg_flag_r & ~i_pe_fcfg_ready, flt_flag_r & ~i_pe_flt_ready};``
     - ``assign flt_kept = {ARRAY_COLS'(0), flt_flag_r & ~i_pe_flt_ready};``
     - noc_row_4x
     - killed
   * - M116
     - ``rtl/noc/bz_noc_row.sv``
     - 260
     - inverted condition
     - ``assign if_pop = if_take_cfg || if_mark || if_drop || (if_load && if_half_r);``
     - ``assign if_pop = if_take_cfg || if_mark || if_drop || (if_load && !if_half_r);``
     - noc_row_4x
     - killed
   * - M117
     - ``rtl/arr/bz_arr.sv``
     - 65
     - off by one
     - ``for (genvar row = 0; row < ARRAY_ROWS; row++) begin : gen_row_flush``
     - ``for (genvar row = 0; row < ARRAY_ROWS - 1; row++) begin : gen_row_flush``
     - arr_reset
     - killed
   * - M118
     - ``rtl/arr/bz_arr.sv``
     - 268
     - wrong operand
     - ``cleared_r  <= flush_r;``
     - ``cleared_r <= i_flush;``
     - arr_idle
     - killed
   * - M119
     - ``rtl/arr/bz_arr.sv``
     - 252
     - off by one
     - ``assign idle_nxt = flush_r || (!work_in &&``
     - ``assign idle_nxt = i_flush || (!work_in &&``
     - arr_idle
     - killed

Results
-------

The table holds 101 rows. 95 are killed, 93 of them by the unit's own tests
and 2 by a top-level test on the small build (M82 and M86), 6 are proved
equivalent by ``eqy``, and none is waived.

The older verdicts come from one complete ``make mutants-all
MUTANT_JOBS=2`` run (53 minutes on a loaded machine, the six proofs taking
69 to 585 s each) and from runs of single rows after it. The complete run
was made on an RTL older than the last ``bz_dma`` and ``bz_seq`` changes
before the abort cut, and every killed row there was killed by the test in
its Test column. M99 was drawn after it, in place of a row whose line the load
realigner's rewrite removed, and M77 was waived in it. Both were then killed
in runs of their own (``scripts/mutants.py --ids``). On the RTL before
the abort cut the CI share killed all 59 of its rows in a clean-checkout
run of ``.ci/run``, and the DMA rows (M08, M26, M27, M33,
M52, M53, M96 and M99) were run again against the DMA bench of that time
and killed. The NoC
rows killed by NoC tests (other than M66 and M71, below), the rows killed by
top-level tests and the six proofs were not run again after that.

M100 to M108 were run on the present RTL with ``scripts/mutants.py --ids``
and an empty ``--top``, so that a survivor of its unit's tests would have
stopped there, and every one was killed by the test in its Test column.
M107 and M108 were run again once the DMA bench drove the abort input, and
``dma_random_s1`` killed both. With
``arr_idle`` among the ``bz_arr`` tests, M76, M78 and M82 were run again
the same way. ``arr_idle`` now kills M76 and M78 ahead of the top-level
tests, so both moved into the CI share. M82 passes ``arr_reset`` and
``arr_idle`` and was not run again on the small build.

M109 to M116, with M66 and M71, were run the same way once ``bz_noc_row``
had its own tests ahead of ``noc_mcast_4x4``, and ``noc_row_4x`` killed all
ten. M66 trips the bench's cycle watchdog and M114 its configuration check.
The other eight stop on an assertion inside ``bz_noc_row``, so the seven new
ones among them were also run in copies with those assertions removed, and
``noc_row_4x`` then failed each of them on its own checks of the PE offers,
the beats and halves taken and the idle output.

M117 to M119 were run the same way, each alone, and each was killed by the
test in its Test column. M118 and M119 fail the idle checks of ``arr_idle``
itself. M118 drops the idle again in the cycle after a flush has set it,
and M119 shows idle while a word taken in the cycle of the port's flush is
still in the array. M117 leaves the flush flop of the last row unwritten,
so it keeps its random initial value. In ``arr_reset`` that value is low,
and the run stops on ``a_row_flush_set`` in ``bz_arr``. We also ran copies
without the two row flush assertions, one with M117 and one with the last
row's flush tied low, and both arr benches passed them.
Their PEs never take a configuration, so every row word leaves its row
stage within two cycles whether the row is flushed or not. The kill of M117
rests on that assertion alone.

Before M117 to M119 were added, ``make mutants MUTANT_JOBS=1`` killed all
68 rows of the share in 17 minutes. Its baselines came from ``make
test-<name>`` runs of the 16 tests that the share uses, not from a whole
``make test``.

New tests
---------

Most new tests run an existing bench with one concurrent assertion bound
into the unit, taken from the interface note.

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - Test
     - Row
     - Check
   * - ``cmd_err_info``
     - M41
     - The error detail and response in the command unit's status are zero
       while its error status is zero (``ERR_INFO`` resets to zero, and an
       error report sets all its fields).
   * - ``pe_stall``
     - M73
     - A PE reports no stall before it has taken a pass configuration
       (``STALL_PE`` counts only PEs in use).
   * - ``arr_count_idle``
     - M79
     - The event sum of the adder tree stays zero until an event arrives.
   * - ``noc_psum_in_idle``
     - M68
     - The psum-in engine is not idle while a column head offers a word.
   * - ``arr_reset``
     - M83
     - A bench of its own (``tb_bz_arr_reset``, 2 x 2), because no unit
       bench contains ``bz_arr``. It resets the array four times, keeps
       every input idle for 40 cycles after each reset with random column
       ready and flush, and expects no column output and zero counter
       increments from the first edge out of reset.
   * - ``arr_count_16``
     - M77
     - ``bz_arr_count`` checks its sum against the plain sum of its inputs
       ceil(log4 ``n``) cycles earlier, the lag of a tree of ``n`` inputs
       (the NoC note, "Array").

M68 leaves ``credit_full`` unassigned, and the idle output of
``bz_noc_psum_in`` then ignores the credits still out. That shows only
after the last read of a command has issued while a column head still holds
words that the array has not taken, which the psum bench reaches. M83 fails
``arr_reset`` in the first cycle after each reset with an ``ARRAY``
increment of 65,535. M77 adds a level to the event adder tree, so the
array's counter increments reach ``bz_csr`` one cycle late in the reduced
build and three in the 16x16 array, with the same values. A top-level test
compares counters only at an idle point and cannot see that, and
``arr_count_16`` fails in its first checked cycle.

Equivalence proofs
------------------

A row that no test kills counts as equivalent only when ``eqy`` proves it
against the unchanged RTL. The runner wraps the unit named in the row's
``dv/eqy`` file in a harness that holds it in reset in its first cycle and
shows its outputs only after that, so both copies start from reset and no
proof rests on initial values. Gold and gate are read with ``read_slang``
from the unchanged and the mutated tree and flattened. Every net is matched
by name except the mutated register and the nets that carry its value,
which the file lists and collects, with the control that decides when the
register is read, into one partition. A net left out of that partition
enters as a free input, and the proof then fails on a state that reset never
reaches. Each partition is proved by temporal induction (``sat
-tempinduct``), and a partition it leaves open goes to ``abc pdr``. Both are
unbounded proofs.

.. list-table::
   :header-rows: 1
   :widths: 10 22 50 18

   * - Row
     - Unit compared
     - Why the fault is not seen
     - Result
   * - M02
     - ``bz_ppu_intake``
     - The ready differs only in the cycle after a reset or flush, when the
       psum slice that it drives is empty.
     - proved
   * - M48
     - ``bz_csr``
     - The clamp gives the minimum when the written field equals it, as the
       unchanged line does.
     - proved
   * - M50
     - ``bz_csr``
     - A load of the upper counter half in the first cycle after reset reads
       snapshot registers that the same reset has cleared.
     - proved
   * - M17, M38
     - ``bz_cmd_check``
     - The check loads both decode registers in ``CHK_DEC_A``, three cycles
       before ``CHK_RULES`` reads them, and a cancel returns to
       ``CHK_IDLE``, which reads neither.
     - proved, every partition by induction
   * - M67
     - ``bz_noc_psum_out`` (four columns)
     - Until a command loads the word count, no command is open, every
       column buffer is empty and no column is ready, and a flush returns to
       that state.
     - proved, the column control by ``abc pdr``

M17 and M38 sit in ``bz_cmd_check_decode``, whose decode word shows both
registers from reset until the first ``CHK_DEC_A``, so the smallest unit
that hides them is ``bz_cmd_check``, which sequences the decode steps. M67
is proved at four columns, the width of the reduced build. The argument
holds for any column count, but the 16-column unit has not been run through
``eqy``. The M67 file was also run against a copy whose command load adds
one to the word count, and ``abc pdr`` found the column control not
equivalent, so the file can fail.

The deliberate faults of the formal proofs are listed in the formal note
("Planted faults").
