// =============================================================================
// tb_tc_props.sv : ownership proof properties as concurrent SVA
// =============================================================================

module tb_tc_props
  import saw_pkg::*;
  import saw_tc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n
);

  // ---------------------------------------------------------------------------
  // Installed set
  // ---------------------------------------------------------------------------
  // Tags change only at an install, so the set written last cycle is the only
  // one whose uniqueness and owners can have changed.
  logic    install_r;
  tc_set_t install_set_r;
  logic    unique_ok;
  logic    owner_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      install_r     <= 1'b0;
      install_set_r <= '0;
    end else begin
      install_r     <= saw_tc.u_lookup.install;
      install_set_r <= saw_tc.u_lookup.set2;
    end
  end

  function automatic tag_entry_t tag_at(input tc_set_t set, input int way);
    case (way)
      0:       return saw_tc.u_lookup.g_tag[0].u_tag.mem_r[set];
      1:       return saw_tc.u_lookup.g_tag[1].u_tag.mem_r[set];
      2:       return saw_tc.u_lookup.g_tag[2].u_tag.mem_r[set];
      3:       return saw_tc.u_lookup.g_tag[3].u_tag.mem_r[set];
      4:       return saw_tc.u_lookup.g_tag[4].u_tag.mem_r[set];
      5:       return saw_tc.u_lookup.g_tag[5].u_tag.mem_r[set];
      6:       return saw_tc.u_lookup.g_tag[6].u_tag.mem_r[set];
      default: return saw_tc.u_lookup.g_tag[7].u_tag.mem_r[set];
    endcase
  endfunction

  always_comb begin
    unique_ok = 1'b1;
    owner_ok  = 1'b1;
    for (int w = 0; w < TC_WAYS; w++) begin
      if (saw_tc.u_lookup.u_repl.valid_r[install_set_r][w]) begin
        if (saw_tc.u_lookup.u_repl.owner_r[install_set_r][w] != tag_at(install_set_r, w).ctx) begin
          owner_ok = 1'b0;
        end
        for (int v = w + 1; v < TC_WAYS; v++) begin
          if (saw_tc.u_lookup.u_repl.valid_r[install_set_r][v] && (tag_at(
                  install_set_r, v
              ) == tag_at(
                  install_set_r, w
              ))) begin
            unique_ok = 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completed invalidates
  // ---------------------------------------------------------------------------
  // A context is gone from its invalidate, or its site's, until a read of it
  // enters the lookup or a touch of it is accepted.
  logic      [NUM_CTX-1:0] gone_r;
  ctx_mask_t               lines_held;
  ctx_mask_t               requests_held;
  logic                    touch_accept;

  assign touch_accept = saw_tc.i_maint_valid && saw_tc.o_maint_ready &&
      (saw_tc.i_maint.op == TCM_TOUCH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gone_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (saw_tc.flash && saw_tc.flash_mask[c]) begin
          gone_r[c] <= 1'b1;
        end else if (((saw_tc.op.kind == OP_READ) && (saw_tc.op.ctx == ctx_id_t'(c))) ||
                     (touch_accept && (saw_tc.i_maint.ctx == ctx_id_t'(c)))) begin
          gone_r[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    lines_held    = '0;
    requests_held = '0;
    if (gone_r != '0) begin
      for (int s = 0; s < TC_SETS; s++) begin
        for (int w = 0; w < TC_WAYS; w++) begin
          if (saw_tc.u_lookup.u_repl.valid_r[s][w]) begin
            lines_held[saw_tc.u_lookup.u_repl.owner_r[s][w]] = 1'b1;
          end
        end
      end
      for (int m = 0; m < TC_MSHRS; m++) begin
        if ((saw_tc.u_mshr.state_r[m] != MSHR_FREE) && saw_tc.u_mshr.want_r[m]) begin
          requests_held[saw_tc.u_mshr.ctx_r[m]] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_unique_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) install_r |-> unique_ok);

  a_owner_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) install_r |-> owner_ok);

  a_gone_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lines_held & gone_r) == '0);

  a_gone_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (requests_held & gone_r) == '0);

  // Cycles in which a gone context was checked against held lines, read by
  // the bench at the end
  int unsigned gone_checks = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && (gone_r != '0) && (lines_held != '0)) begin
      gone_checks++;
    end
  end

endmodule

bind saw_tc tb_tc_props u_props (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n)
);
