// =============================================================================
// tb_norm.sv : saw_norm unit testbench
// =============================================================================

module tb_norm
  import saw_pkg::*;
#(
    parameter string NAME = "tb_norm"
);

  // Figures of the specification, from the last group token of a pulse to its
  // result and from the last coarse group token to the coarse peak
  localparam int unsigned NORM_LATENCY = 37;
  localparam int unsigned LC_LATENCY = 7;

  localparam int unsigned STAMP_W = 32;
  localparam int unsigned BEGIN_W = $bits(norm_begin_t);
  localparam int unsigned WIN_W = $bits(norm_win_t);
  localparam int unsigned REF_W = $bits(norm_ref_t);
  localparam int unsigned GROUP_W = $bits(norm_group_t);
  localparam int unsigned RESULT_W = $bits(result_t);
  localparam int unsigned LC_W = $bits(slot_t) + $bits(lag_t);
  localparam int unsigned MAX_BEGIN = 1 << 12;
  localparam int unsigned MAX_WIN = 1 << 15;
  localparam int unsigned MAX_REF = 1 << 16;
  localparam int unsigned MAX_GROUP = 1 << 15;
  localparam int unsigned MAX_EVENT = 1 << 8;
  localparam int unsigned RESET_CYCLES = 10;
  localparam int unsigned DRAIN_CYCLES = 200;
  localparam int unsigned WATCHDOG_CYCLES = 1 << 21;

  typedef enum int {
    COUNT_BEGIN   = 0,
    COUNT_WIN     = 1,
    COUNT_REF     = 2,
    COUNT_GROUP   = 3,
    COUNT_ABANDON = 4,
    COUNT_RESET   = 5,
    COUNT_EXPECT  = 6,
    COUNT_LC      = 7,
    COUNT_END     = 8
  } count_e;

  // ---------------------------------------------------------------------------
  // Stimulus and expected values
  // ---------------------------------------------------------------------------
  logic        [ STAMP_W+BEGIN_W-1:0] begin_mem     [MAX_BEGIN];
  logic        [   STAMP_W+WIN_W-1:0] win_mem       [  MAX_WIN];
  logic        [   STAMP_W+REF_W-1:0] ref_mem       [  MAX_REF];
  logic        [ STAMP_W+GROUP_W-1:0] group_mem     [MAX_GROUP];
  logic        [         STAMP_W+1:0] abandon_mem   [MAX_EVENT];
  logic        [       2*STAMP_W-1:0] reset_mem     [MAX_EVENT];
  logic        [STAMP_W+RESULT_W-1:0] expect_mem    [MAX_BEGIN];
  logic        [    STAMP_W+LC_W-1:0] lc_mem        [MAX_BEGIN];
  logic        [                31:0] counts        [        9];

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                               clk;
  logic                               rst_n;
  logic                               begin_valid;
  norm_begin_t                        begin_token;
  logic                               win_valid;
  norm_win_t                          win_token;
  logic                               ref_valid;
  norm_ref_t                          ref_token;
  logic                               group_valid;
  norm_group_t                        group_token;
  logic                               abandon_valid;
  slot_t                              abandon_slot;
  logic                               lc_valid;
  slot_t                              lc_slot;
  lag_t                               lc;
  logic                               res_valid;
  result_t                            res;

  saw_norm u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_begin_valid  (begin_valid),
      .i_begin        (begin_token),
      .i_win_valid    (win_valid),
      .i_win          (win_token),
      .i_ref_valid    (ref_valid),
      .i_ref          (ref_token),
      .i_group_valid  (group_valid),
      .i_group        (group_token),
      .i_abandon_valid(abandon_valid),
      .i_abandon_slot (abandon_slot),
      .o_lc_valid     (lc_valid),
      .o_lc_slot      (lc_slot),
      .o_lc           (lc),
      .o_res_valid    (res_valid),
      .o_res          (res)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int unsigned cycle;
  int unsigned passed;
  int unsigned failed;
  int unsigned begin_ptr;
  int unsigned win_ptr;
  int unsigned ref_ptr;
  int unsigned group_ptr;
  int unsigned abandon_ptr;
  int unsigned expect_ptr;
  int unsigned lc_ptr;
  int unsigned seen_valid;
  int unsigned seen_invalid;
  int unsigned seen_edge;
  int unsigned seen_pass;
  int unsigned seen_fail;
  int unsigned seen_coarse;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic logic in_reset(input int unsigned now);
    if (now < RESET_CYCLES) begin
      return 1'b1;
    end
    for (int unsigned index = 0; index < counts[COUNT_RESET]; index++) begin
      if (now >= reset_mem[index][2*STAMP_W-1:STAMP_W]
          && now < reset_mem[index][2*STAMP_W-1:STAMP_W] + reset_mem[index][STAMP_W-1:0]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic fail(input string what);
    failed++;
    $display("%s: FAIL at cycle %0d: %s", NAME, cycle, what);
  endtask

  task automatic show_result(input string label, input result_t value);
    $display("  %s ticket %0d ctx %0d seg %0d ts %0h seq %0h gen %0d lag %0d phase %0d", label,
             value.ticket, value.ctx, value.seg, value.timestamp, value.seq, value.gen, value.lag,
             value.phase);
    $display("  %s rho %0h rho_side %0h rho2 %0h valid %0b edge %0b pass %0b mode %0d", label,
             value.rho, value.rho_side, value.rho2, value.valid, value.edge_hit, value.pass,
             value.mode);
  endtask

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  // Inputs for a cycle are applied at the falling edge before it, and the
  // outputs seen at that edge belong to the same cycle.
  task automatic drive(input int unsigned now);
    rst_n         = !in_reset(now);
    begin_valid   = 1'b0;
    win_valid     = 1'b0;
    ref_valid     = 1'b0;
    group_valid   = 1'b0;
    abandon_valid = 1'b0;

    if (begin_ptr < counts[COUNT_BEGIN]
        && begin_mem[begin_ptr][STAMP_W+BEGIN_W-1:BEGIN_W] == now) begin
      begin_valid = 1'b1;
      begin_token = begin_mem[begin_ptr][BEGIN_W-1:0];
      begin_ptr++;
    end
    if (win_ptr < counts[COUNT_WIN] && win_mem[win_ptr][STAMP_W+WIN_W-1:WIN_W] == now) begin
      win_valid = 1'b1;
      win_token = win_mem[win_ptr][WIN_W-1:0];
      win_ptr++;
    end
    if (ref_ptr < counts[COUNT_REF] && ref_mem[ref_ptr][STAMP_W+REF_W-1:REF_W] == now) begin
      ref_valid = 1'b1;
      ref_token = ref_mem[ref_ptr][REF_W-1:0];
      ref_ptr++;
    end
    if (group_ptr < counts[COUNT_GROUP]
        && group_mem[group_ptr][STAMP_W+GROUP_W-1:GROUP_W] == now) begin
      group_valid = 1'b1;
      group_token = group_mem[group_ptr][GROUP_W-1:0];
      group_ptr++;
    end
    if (abandon_ptr < counts[COUNT_ABANDON] && abandon_mem[abandon_ptr][STAMP_W+1:2] == now) begin
      abandon_valid = 1'b1;
      abandon_slot  = abandon_mem[abandon_ptr][1:0];
      abandon_ptr++;
    end

    // Every token must have been applied in its own cycle
    if ((begin_ptr < counts[COUNT_BEGIN] && begin_mem[begin_ptr][STAMP_W+BEGIN_W-1:BEGIN_W] <= now)
        || (win_ptr < counts[COUNT_WIN] && win_mem[win_ptr][STAMP_W+WIN_W-1:WIN_W] <= now)
        || (ref_ptr < counts[COUNT_REF] && ref_mem[ref_ptr][STAMP_W+REF_W-1:REF_W] <= now)
        || (group_ptr < counts[COUNT_GROUP]
        && group_mem[group_ptr][STAMP_W+GROUP_W-1:GROUP_W] <= now)) begin
      fail("stimulus out of cycle order");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checkers
  // ---------------------------------------------------------------------------
  task automatic check(input int unsigned now);
    if (!rst_n) begin
      if (res_valid || lc_valid) begin
        fail("output strobe during reset");
      end
      return;
    end

    if (res_valid) begin
      if (expect_ptr >= counts[COUNT_EXPECT]) begin
        fail("result with none expected");
        show_result("got", res);
      end else begin
        result_t     want;
        int unsigned token_cycle;
        want        = expect_mem[expect_ptr][RESULT_W-1:0];
        token_cycle = expect_mem[expect_ptr][STAMP_W+RESULT_W-1:RESULT_W];
        if (res !== want) begin
          fail($sformatf("result %0d differs from the model", expect_ptr));
          show_result("got ", res);
          show_result("want", want);
        end else if (now - token_cycle != NORM_LATENCY) begin
          fail($sformatf(
               "result %0d latency %0d, specified %0d", expect_ptr, now - token_cycle, NORM_LATENCY
               ));
        end else begin
          passed++;
          seen_valid += want.valid;
          seen_invalid += !want.valid;
          seen_edge += want.edge_hit;
          seen_pass += want.pass;
          seen_fail += want.valid && !want.edge_hit && !want.pass;
          seen_coarse += want.mode == MODE_COARSE_FINE;
        end
        expect_ptr++;
      end
    end

    if (lc_valid) begin
      if (lc_ptr >= counts[COUNT_LC]) begin
        fail($sformatf("coarse peak with none expected, slot %0d lag %0d", lc_slot, lc));
      end else begin
        int unsigned token_cycle;
        token_cycle = lc_mem[lc_ptr][STAMP_W+LC_W-1:LC_W];
        if ({lc_slot, lc} !== lc_mem[lc_ptr][LC_W-1:0]) begin
          fail($sformatf(
               "coarse peak %0d: slot %0d lag %0d, want %0h",
               lc_ptr,
               lc_slot,
               lc,
               lc_mem[lc_ptr][LC_W-1:0]
               ));
        end else if (now - token_cycle != LC_LATENCY) begin
          fail($sformatf(
               "coarse peak %0d latency %0d, specified %0d", lc_ptr, now - token_cycle, LC_LATENCY
               ));
        end else begin
          passed++;
        end
        lc_ptr++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    $readmemh("counts.hex", counts);
    if (counts[COUNT_BEGIN] == 0 || counts[COUNT_WIN] == 0 || counts[COUNT_REF] == 0
        || counts[COUNT_GROUP] == 0 || counts[COUNT_ABANDON] == 0 || counts[COUNT_RESET] == 0
        || counts[COUNT_EXPECT] == 0 || counts[COUNT_LC] == 0) begin
      $fatal(1, "%s: a stimulus file is empty", NAME);
    end
    if (counts[COUNT_BEGIN] > MAX_BEGIN || counts[COUNT_WIN] > MAX_WIN
        || counts[COUNT_REF] > MAX_REF || counts[COUNT_GROUP] > MAX_GROUP
        || counts[COUNT_ABANDON] > MAX_EVENT || counts[COUNT_RESET] > MAX_EVENT
        || counts[COUNT_EXPECT] > MAX_BEGIN || counts[COUNT_LC] > MAX_BEGIN) begin
      $fatal(1, "%s: stimulus larger than the testbench memories", NAME);
    end
    $readmemh("begin.hex", begin_mem, 0, counts[COUNT_BEGIN] - 1);
    $readmemh("win.hex", win_mem, 0, counts[COUNT_WIN] - 1);
    $readmemh("ref.hex", ref_mem, 0, counts[COUNT_REF] - 1);
    $readmemh("group.hex", group_mem, 0, counts[COUNT_GROUP] - 1);
    $readmemh("abandon.hex", abandon_mem, 0, counts[COUNT_ABANDON] - 1);
    $readmemh("reset.hex", reset_mem, 0, counts[COUNT_RESET] - 1);
    $readmemh("expect.hex", expect_mem, 0, counts[COUNT_EXPECT] - 1);
    $readmemh("lc.hex", lc_mem, 0, counts[COUNT_LC] - 1);

    cycle = 0;
    drive(0);
    forever begin
      @(negedge clk);
      check(cycle);
      drive(cycle);
      if (cycle >= counts[COUNT_END] + DRAIN_CYCLES) begin
        break;
      end
    end

    if (begin_ptr != counts[COUNT_BEGIN] || win_ptr != counts[COUNT_WIN]
        || ref_ptr != counts[COUNT_REF] || group_ptr != counts[COUNT_GROUP]
        || abandon_ptr != counts[COUNT_ABANDON]) begin
      fail("stimulus not fully applied");
    end
    if (expect_ptr != counts[COUNT_EXPECT]) begin
      fail($sformatf("%0d of %0d results seen", expect_ptr, counts[COUNT_EXPECT]));
    end
    if (lc_ptr != counts[COUNT_LC]) begin
      fail($sformatf("%0d of %0d coarse peaks seen", lc_ptr, counts[COUNT_LC]));
    end

    // The stimulus must keep covering every outcome
    if (seen_invalid == 0 || seen_edge == 0 || seen_pass == 0 || seen_fail == 0
        || seen_coarse == 0) begin
      fail($sformatf(
           "outcomes not covered: invalid %0d edge %0d pass %0d fail %0d coarse %0d",
           seen_invalid,
           seen_edge,
           seen_pass,
           seen_fail,
           seen_coarse
           ));
    end
    $display("%s: results valid %0d invalid %0d edge %0d pass %0d fail %0d coarse-fine %0d", NAME,
             seen_valid, seen_invalid, seen_edge, seen_pass, seen_fail, seen_coarse);
    $display("%s: latency %0d cycles from last group token to result, %0d to coarse peak", NAME,
             NORM_LATENCY, LC_LATENCY);
    $display("%s: %0d passed, %0d failed", NAME, passed, failed);
    if (failed != 0) begin
      $fatal(1, "%s: %0d checks failed", NAME, failed);
    end
    $finish;
  end

  initial begin
    #(10 * WATCHDOG_CYCLES);
    $fatal(1, "%s: watchdog expired at cycle %0d", NAME, cycle);
  end

endmodule
