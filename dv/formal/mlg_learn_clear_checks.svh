// Induction helpers on the swaps and clears of the watched channel, shared
// by the presence proofs. The including proof sets clear_checks_on.
  always_comb begin
    if (clear_checks_on) begin
      // Swaps happen between tiles, and never while a clear runs
      if (u_learn.lrn_swap_wait) begin
        assert (state == ST_GATE || state == ST_DRAIN);
        assert (!scb_clear_busy && !u_learn.u_aging.lrn_clear_pend && !lrn_clear_start);
      end
      if (lrn_clear_start) assert (flip && !scb_clear_busy && u_learn.u_aging.lrn_clear_pend);
      if (u_learn.u_aging.lrn_clear_pend && !scb_clear_busy) assert (lrn_clear_start);
      if (lrn_clear_start || u_learn.u_aging.lrn_clear_pend || scb_clear_busy) begin
        assert (lrn_clear_half != lrn_active_half);
      end

      // A running clear stays in the shadow half
      if (u_clear.scb_active_r != '0) assert (u_clear.scb_last_row_r == clear_last);
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (u_clear.scb_active_r[b]) begin
          assert (clear_engine_rows[b] >= clear_first && clear_engine_rows[b] <= clear_last);
        end
      end

      // No clear while shadow inserts run: a frame that starts them during a
      // clear waits for it, and a swap turns them off
      if (so && (state == ST_LOOKUP || state == ST_INSERT)) begin
        assert (!scb_clear_busy && !u_learn.u_aging.lrn_clear_pend && !lrn_clear_start);
      end
      if (u_learn.lrn_swap_wait) assert (!so);
      if (u_learn.u_aging.lrn_clear_wait_q) assert (state == ST_GATE);
      if (so && (scb_clear_busy || u_learn.u_aging.lrn_clear_pend || lrn_clear_start) &&
          !u_learn.u_aging.lrn_clear_wait_q) begin
        assert ((state == ST_IDLE || state == ST_DRAIN) && !u_learn.u_aging.lrn_frame_open_r);
      end
    end
  end
