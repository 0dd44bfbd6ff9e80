// =============================================================================
// tb_tc_mutant_checks.svh : cases added for surviving planted faults
// =============================================================================

  // ---------------------------------------------------------------------------
  // Swap of a touched context with touch lookups in flight
  // ---------------------------------------------------------------------------
  // The swap lands at a different offset from the start of the touch in each
  // pass, so that some passes stop the touch while its lookups are still in
  // the pipeline. The touch of the new base, sent after the cancel, must
  // then fetch every line of it, and no line of the old base may be left.
  int unsigned swap_in_flight;

  always @(posedge clk) begin
    if (rst_n && swap_valid && (dut.u_maint.walk_state_r[1] == 2'd2) &&
        (dut.u_maint.walk_flight_r[1] != '0)) begin
      swap_in_flight++;
    end
  end

  task automatic case_swap_touch_in_flight();
    line_addr_t old_base;
    line_addr_t new_base;
    $display("tb_tc: swap of a touched context with touch lookups in flight");
    swap_in_flight = 0;
    latency_min    = 2;
    latency_max    = 8;
    for (int offset = 0; offset < 12; offset++) begin
      reset_dut(1'b0);
      issue_pct = 100;
      old_base  = line_addr_t'(34'h2_0000 + 34'(offset) * 34'h100);
      new_base  = line_addr_t'(34'h2_8000 + 34'(offset) * 34'h100);
      ctx_cfg[5].tmpl_base <= @(posedge clk) old_base;
      send_maint(TCM_TOUCH, 5, 1, old_base);
      wait_cycles(offset);
      send_swap(5, old_base, new_base);
      send_maint(TCM_TOUCH, 5, 1, new_base);
      wait_until_pending_clear(5, "purge after a swap under a touch");
      wait_quiet("touch of the new base after a swap");
      for (int k = 0; k < TMPL_LINES; k++) begin
        check(!holds(5, old_base + k), $sformatf(
              "offset %0d: line %0d of the old base left after the swap", offset, k));
        check(holds(5, new_base + k), $sformatf(
              "offset %0d: touch of the new base missed line %0d", offset, k));
      end
    end
    check(swap_in_flight != 0, "no swap landed with touch lookups in flight");
    $display("tb_tc: %0d swaps landed with touch lookups in flight", swap_in_flight);
    latency_min = 2;
    latency_max = 40;
  endtask

  // ---------------------------------------------------------------------------
  // Reads in the decision window of a context invalidate
  // ---------------------------------------------------------------------------
  // A read of an invalidated context that is still between the tag read and
  // the decision is answered with an error, at once when its stream has no
  // older read queued, or in order behind the queued ones. The invalidate
  // lands at a different offset in each pass, with and without an older
  // held miss on the same stream, and every read must be answered exactly
  // once.
  int unsigned abort_read_empty;
  int unsigned abort_read_queued;

  always @(posedge clk) begin
    if (rst_n && (dut.u_lookup.s2_r.kind == OP_READ) && dut.u_lookup.abort2 &&
        !dut.u_lookup.cancel2) begin
      if (dut.u_lookup.order_empty) begin
        abort_read_empty++;
      end else begin
        abort_read_queued++;
      end
    end
  end

  task automatic case_abort_in_decision();
    line_addr_t held;
    $display("tb_tc: reads in the decision window of a context invalidate");
    abort_read_empty  = 0;
    abort_read_queued = 0;
    for (int pass = 0; pass < 16; pass++) begin
      bit queued;
      queued = pass[0];
      reset_dut(1'b0);
      issue_pct = 100;
      held      = spread_line(12'h7A0 + 12'(pass), 80);
      if (queued) begin
        hold_line[u64_t'(held)] = 1'b1;
        read_line(6, 1, held, 1'b0, 1'b1);
        wait_cycles(12);
      end
      for (int k = 0; k < 6; k++) begin
        read_line(6, 1, spread_line(12'h7B0 + 12'(k), 81 + k), 1'b0, 1'b0);
      end
      wait_cycles(pass / 2);
      send_maint(TCM_INVAL_CTX, 6, 0, '0);
      release_line(held);
      wait_quiet("reads around a context invalidate");
      check(responses[1] == (queued ? 7 : 6), $sformatf(
            "pass %0d: %0d answers for %0d reads around an invalidate", pass, responses[1],
            queued ? 7 : 6));
    end
    check(abort_read_empty != 0 && abort_read_queued != 0, $sformatf(
          "invalidate window reached %0d reads with an empty and %0d with a queued stream",
          abort_read_empty, abort_read_queued));
    $display("tb_tc: invalidate window reached %0d reads with an empty and %0d with a queued stream",
             abort_read_empty, abort_read_queued);
  endtask

  task automatic run_mutant_checks();
    case_swap_touch_in_flight();
    case_abort_in_decision();
  endtask
