Mutation testing
================

These are deliberate test bugs planted in copies of the tree. Each row changes
one line of unit RTL, and the named test is run against that copy. A mutant is
killed when the test fails on its own checks, assertions or watchdog. A build
error or a wall-clock time-out is not a kill.

Rows M09, M10, M15, M18 and M20 left the table when their lines were removed
from the RTL (``bz_seq_layer.sv`` and ``bz_seq_div.sv`` were deleted), and
M31 to M35 were drawn to keep 30 rows. Row M04 left when the weight-load
condition of ``bz_seq_load.sv`` was rewritten, and M36 was drawn in its
place. Rows whose lines moved keep their old and new text with the new file
and line number (M01, M02 and M28 moved to ``bz_ppu_intake.sv`` and M17 to
``bz_cmd_check_decode.sv`` when those modules were split out, and M17 took
the new line's spacing). When ``bz_cmd_window.sv`` was split out of
``bz_cmd.sv`` the lines of M11 and M14 were rewritten with the window's own
port names, and the line of M13 in ``bz_dma_wr.sv`` gained a second
condition, so those three rows left and M37 to M39 were drawn. M25 moved to
``bz_seq_build.sv`` and M12 and M16 moved within ``bz_seq_pass.sv`` when the
pass builder was split out, with their text unchanged.

.. list-table::
   :header-rows: 1

   * - Id
     - File
     - Line
     - Old text
     - New text
     - Test
     - Result
   * - M01
     - ``rtl/ppu/bz_ppu_intake.sv``
     - 268
     - ``if (accept) begin``
     - ``if (!(accept)) begin``
     - ppu_random_s5
     - killed
   * - M02
     - ``rtl/ppu/bz_ppu_intake.sv``
     - 349
     - ``ready_r    <= 1'b0;``
     - ``ready_r    <= 1'b1;``
     - ppu_random_s5
     - waived: equivalent by reading, the psum register slice in front of the intake clears its valid on the same reset and flush, and nothing else reads ready_r, so no word is accepted in the first cycle after either whatever ready_r holds
   * - M03
     - ``rtl/pe/bz_pe_chain.sv``
     - 188
     - ``if (send) begin``
     - ``if (!(send)) begin``
     - pe_random_head
     - killed
   * - M05
     - ``rtl/dma/bz_dma_wr.sv``
     - 495
     - ``err_valid_r  <= 1'b0;``
     - ``err_valid_r  <= 1'b1;``
     - dma_random_s1
     - killed
   * - M06
     - ``rtl/feed/bz_feed_ifmap.sv``
     - 149
     - ``if (!clear_n || cmd_pop) begin``
     - ``if (!(!clear_n || cmd_pop)) begin``
     - feed_random
     - killed
   * - M07
     - ``rtl/dma/bz_dma_rd_data.sv``
     - 222
     - ``if (take_piece) begin``
     - ``if (!(take_piece)) begin``
     - dma_random_s1
     - killed
   * - M08
     - ``rtl/dma/bz_dma_wr.sv``
     - 245
     - ``aw_valid_r <= 1'b0;``
     - ``aw_valid_r <= 1'b1;``
     - dma_random_s1
     - killed
   * - M12
     - ``rtl/seq/bz_seq_pass.sv``
     - 238
     - ``if (i_mark_ready) begin``
     - ``if (!(i_mark_ready)) begin``
     - seq_conv
     - killed
   * - M16
     - ``rtl/seq/bz_seq_pass.sv``
     - 255
     - ``passes_r <= passes_r + 1'b1;``
     - ``passes_r <= passes_r + 1'b0;``
     - seq_conv
     - killed
   * - M17
     - ``rtl/cmd/bz_cmd_check_decode.sv``
     - 130
     - ``a_is_fence      <= 1'b0;``
     - ``a_is_fence      <= 1'b1;``
     - cmd_full
     - waived: equivalent by reading, a_is_fence is loaded in CHK_DEC_A before CHK_RULES reads it, so its reset value is never used
   * - M19
     - ``rtl/cmd/bz_cmd_check.sv``
     - 453
     - ``overlap_free = 1'b0;``
     - ``overlap_free = 1'b1;``
     - cmd_full
     - killed
   * - M21
     - ``rtl/noc/bz_noc_row.sv``
     - 138
     - ``o_pe_cfg[col].tail    = pend_col_used[col] && pend_row_tail;``
     - ``o_pe_cfg[col].tail    = pend_col_used[col] || pend_row_tail;``
     - noc_mcast_4x4
     - killed
   * - M22
     - ``rtl/noc/bz_noc_psum_out.sv``
     - 161
     - ``assign pair_full[col] = count_r >= COUNT_W'(2);``
     - ``assign pair_full[col] = count_r > COUNT_W'(2);``
     - noc_psum_4x4
     - killed
   * - M23
     - ``rtl/feed/bz_feed_ifmap.sv``
     - 88
     - ``weave_log = 2'd0;``
     - ``weave_log = 2'd1;``
     - feed_random
     - killed
   * - M24
     - ``rtl/pe/bz_pe_weight.sv``
     - 155
     - ``busy_r       <= 1'b0;``
     - ``busy_r       <= 1'b1;``
     - pe_random_head
     - killed
   * - M25
     - ``rtl/seq/bz_seq_build.sv``
     - 365
     - ``low_hi_r <= IMG_W'(h0_r + eu_last_r + ROW_WIDTH'(r_max_r));``
     - ``low_hi_r <= IMG_W'(h0_r - eu_last_r + ROW_WIDTH'(r_max_r));``
     - seq_conv
     - killed
   * - M26
     - ``rtl/dma/bz_dma_wr.sv``
     - 493
     - ``store_done_r <= 1'b0;``
     - ``store_done_r <= 1'b1;``
     - dma_random_s1
     - killed
   * - M27
     - ``rtl/dma/bz_dma_wr.sv``
     - 458
     - ``assign b_hs = i_axi_bvalid && o_axi_bready;``
     - ``assign b_hs = i_axi_bvalid || o_axi_bready;``
     - dma_random_s1
     - killed
   * - M28
     - ``rtl/ppu/bz_ppu_intake.sv``
     - 91
     - ``slot_summed_nxt[sum_slot_r] = 1'b1;``
     - ``slot_summed_nxt[sum_slot_r] = 1'b0;``
     - ppu_random_s5
     - killed
   * - M29
     - ``rtl/ppu/bz_ppu_lane.sv``
     - 47
     - ``sum_r      <= i_acc + i_bias;``
     - ``sum_r      <= i_acc - i_bias;``
     - ppu_random_s5
     - killed
   * - M30
     - ``rtl/seq/bz_seq_load.sv``
     - 320
     - ``group_r      <= group_r + 1'b1;``
     - ``group_r      <= group_r + 1'b0;``
     - seq_conv
     - killed
   * - M31
     - ``rtl/feed/bz_feed_pipe.sv``
     - 389
     - ``end else if (tail.read) begin``
     - ``end else if (!(tail.read)) begin``
     - feed_random
     - killed
   * - M32
     - ``rtl/ppu/bz_ppu_param.sv``
     - 99
     - ``if (M4_W'(group_r) >= m4_r) begin``
     - ``if (!(M4_W'(group_r) >= m4_r)) begin``
     - ppu_random_s5
     - killed
   * - M33
     - ``rtl/dma/bz_dma_wr_data.sv``
     - 211
     - ``assign limit = base + glb_size_t'((row_pos + ROW_POS_W'(GLB_WORD_BYTES - 1)) >> BEAT_W);``
     - ``assign limit = base + glb_size_t'((row_pos + ROW_POS_W'(GLB_WORD_BYTES + 1)) >> BEAT_W);``
     - dma_random_s1
     - killed
   * - M34
     - ``rtl/pe/bz_pe_ctrl.sv``
     - 110
     - ``running_r <= 1'b0;``
     - ``running_r <= 1'b1;``
     - pe_random_head
     - killed
   * - M35
     - ``rtl/seq/bz_seq_tile.sv``
     - 106
     - ``last_r      <= 1'b0;``
     - ``last_r      <= 1'b1;``
     - seq_conv
     - killed
   * - M36
     - ``rtl/cmd/bz_cmd.sv``
     - 422
     - ``err_pending_nxt = 1'b1;``
     - ``err_pending_nxt = 1'b0;``
     - cmd_full
     - killed
   * - M37
     - ``rtl/pe/bz_pe.sv``
     - 307
     - ``if (issue) begin``
     - ``if (!(issue)) begin``
     - pe_random_head
     - killed
   * - M38
     - ``rtl/cmd/bz_cmd_check_decode.sv``
     - 131
     - ``a_reserved_ok   <= 1'b0;``
     - ``a_reserved_ok   <= 1'b1;``
     - cmd_full
     - known survivor: equivalent by reading, a_reserved_ok is loaded in CHK_DEC_A before CHK_RULES reads it, as for M17; two rows are already waived and no eqy proof was made
   * - M39
     - ``rtl/feed/bz_feed_pipe.sv``
     - 166
     - ``pending_r <= pending_r + FLIGHT_W'(issued_read) - FLIGHT_W'(fresh);``
     - ``pending_r <= pending_r - FLIGHT_W'(issued_read) - FLIGHT_W'(fresh);``
     - feed_random
     - killed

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
     - ``formal-glb-progress_pdr``
     - caught, eight cycles without progress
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
