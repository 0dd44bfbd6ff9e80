// =============================================================================
// saw_xcor_win.sv : window slots and window loader
// =============================================================================

module saw_xcor_win
  import saw_pkg::*;
#(
    localparam int unsigned NUM_SLOTS = XCOR_SLOTS,
    localparam int unsigned ROW_IDX_W = WROW_W + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slot table
    input logic   [NUM_SLOTS-1:0] i_slot_active,
    input logic   [NUM_SLOTS-1:0] i_slot_release,
    input pulse_t                 i_slot_pulse  [NUM_SLOTS],

    // Array reads of the running slot
    input  slot_t                       i_run_slot,
    input  logic signed [ROW_IDX_W-1:0] i_row_index,
    output beat_t                       o_rows       [TAP_ROWS],
    output logic                        o_rows_ok,
    output logic        [NUM_SLOTS-1:0] o_slot_begun,
    output logic        [NUM_SLOTS-1:0] o_slot_loaded,

    // Window buffer loader channel
    output logic    o_ld_valid,
    output seg_rd_t o_ld,
    input  logic    i_ld_data_valid,
    input  row_t    i_ld_data,

    // Normalizer tokens
    output logic        o_begin_valid,
    output norm_begin_t o_begin,
    output logic        o_win_valid,
    output norm_win_t   o_win
);

  localparam int unsigned ROWS = WIN_ROWS;
  localparam int unsigned LD_ROW_W = SEG_ROW_W;

  // ---------------------------------------------------------------------------
  // Loader
  // ---------------------------------------------------------------------------
  // One slot is loaded at a time, header row first, so the begin token of a
  // slot always precedes its window rows. The running slot goes first.
  logic                    ld_active_r;
  slot_t                   ld_slot_r;
  seg_id_t                 ld_seg_r;
  logic    [ LD_ROW_W-1:0] ld_row_r;
  logic    [NUM_SLOTS-1:0] started_r;
  logic    [NUM_SLOTS-1:0] load_wanted;
  logic                    ld_last;
  logic                    ld_free;
  logic                    ld_start;
  slot_t                   start_slot;

  assign load_wanted = i_slot_active & ~started_r & ~i_slot_release;
  assign ld_last    = ld_active_r && ld_row_r == LD_ROW_W'(ROWS);
  assign ld_free    = !ld_active_r || ld_last || i_slot_release[ld_slot_r];
  assign ld_start   = ld_free && (|load_wanted);

  always_comb begin
    start_slot = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (load_wanted[s]) begin
        start_slot = slot_t'(s);
      end
    end
    if (load_wanted[i_run_slot]) begin
      start_slot = i_run_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ld_active_r <= 1'b0;
      started_r   <= '0;
    end else begin
      if (ld_start) begin
        ld_active_r <= 1'b1;
      end else if (ld_free) begin
        ld_active_r <= 1'b0;
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (i_slot_release[s]) begin
          started_r[s] <= 1'b0;
        end else if (ld_start && start_slot == slot_t'(s)) begin
          started_r[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ld_start) begin
      ld_slot_r <= start_slot;
      ld_seg_r  <= i_slot_pulse[start_slot].seg;
      ld_row_r  <= '0;
    end else if (ld_active_r) begin
      ld_row_r <= ld_row_r + 1'b1;
    end
  end

  assign o_ld_valid = ld_active_r;
  assign o_ld.seg   = ld_seg_r;
  assign o_ld.row   = ld_row_r;

  // ---------------------------------------------------------------------------
  // Read tags
  // ---------------------------------------------------------------------------
  // A read of a released slot still returns data, so the issue pipe keeps
  // every read and the live pipe drops those of released slots.
  logic  [SEG_RD_LAT-1:0] tag_valid_r;
  logic  [SEG_RD_LAT-1:0] tag_live_r;
  slot_t                  tag_slot_r   [SEG_RD_LAT];
  logic  [  LD_ROW_W-1:0] tag_row_r    [SEG_RD_LAT];
  logic                   arrive_valid;
  slot_t                  arrive_slot;
  logic  [  LD_ROW_W-1:0] arrive_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
      tag_live_r  <= '0;
    end else begin
      tag_valid_r[0] <= ld_active_r;
      tag_live_r[0]  <= ld_active_r && !i_slot_release[ld_slot_r];
      for (int d = 1; d < SEG_RD_LAT; d++) begin
        tag_valid_r[d] <= tag_valid_r[d-1];
        tag_live_r[d]  <= tag_live_r[d-1] && !i_slot_release[tag_slot_r[d-1]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    tag_slot_r[0] <= ld_slot_r;
    tag_row_r[0]  <= ld_row_r;
    for (int d = 1; d < SEG_RD_LAT; d++) begin
      tag_slot_r[d] <= tag_slot_r[d-1];
      tag_row_r[d]  <= tag_row_r[d-1];
    end
  end

  assign arrive_slot  = tag_slot_r[SEG_RD_LAT-1];
  assign arrive_row   = tag_row_r[SEG_RD_LAT-1];
  assign arrive_valid = tag_live_r[SEG_RD_LAT-1] && !i_slot_release[arrive_slot];

  // ---------------------------------------------------------------------------
  // Window rows
  // ---------------------------------------------------------------------------
  logic  [NUM_SLOTS-1:0]           begun_r;
  logic  [     ROWS-1:0]           row_valid_r[NUM_SLOTS];

  // Packed, so synthesis builds the rows from flops and infers no memory
  beat_t [NUM_SLOTS-1:0][ROWS-1:0] rows_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      begun_r <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        row_valid_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (i_slot_release[s]) begin
          begun_r[s]     <= 1'b0;
          row_valid_r[s] <= '0;
        end else if (arrive_valid && arrive_slot == slot_t'(s)) begin
          if (arrive_row == '0) begin
            begun_r[s] <= 1'b1;
          end else begin
            row_valid_r[s][WROW_W'(arrive_row-1'b1)] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (arrive_valid && arrive_row != '0) begin
      rows_r[arrive_slot][WROW_W'(arrive_row-1'b1)] <= row_to_beat(i_ld_data);
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_state
    assign o_slot_begun[s]  = begun_r[s];
    assign o_slot_loaded[s] = begun_r[s] && (&row_valid_r[s]);
  end

  // ---------------------------------------------------------------------------
  // Array reads
  // ---------------------------------------------------------------------------
  // Rows outside the window read as zero and never stall the array.
  logic signed [ROW_IDX_W-1:0] read_index  [TAP_ROWS];
  logic        [ TAP_ROWS-1:0] read_inside;
  logic        [ TAP_ROWS-1:0] read_ok;

  always_comb begin
    for (int q = 0; q < TAP_ROWS; q++) begin
      read_index[q]  = i_row_index + ROW_IDX_W'(q);
      read_inside[q] = read_index[q] >= 0 && read_index[q] < ROW_IDX_W'(ROWS);
      o_rows[q]      = '0;
      read_ok[q]     = 1'b1;
      if (read_inside[q]) begin
        o_rows[q]  = rows_r[i_run_slot][WROW_W'(read_index[q])];
        read_ok[q] = row_valid_r[i_run_slot][WROW_W'(read_index[q])];
      end
    end
  end

  assign o_rows_ok = &read_ok;

  // ---------------------------------------------------------------------------
  // Begin and window tokens
  // ---------------------------------------------------------------------------
  logic        begin_valid_r;
  norm_begin_t begin_r;
  logic        win_valid_r;
  norm_win_t   win_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      begin_valid_r <= 1'b0;
      win_valid_r   <= 1'b0;
    end else begin
      begin_valid_r <= arrive_valid && arrive_row == '0;
      win_valid_r   <= arrive_valid && arrive_row != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (arrive_valid && arrive_row == '0) begin
      begin_r.slot      <= arrive_slot;
      begin_r.ticket    <= i_slot_pulse[arrive_slot].ticket;
      begin_r.ctx       <= i_slot_pulse[arrive_slot].ctx;
      begin_r.seg       <= i_slot_pulse[arrive_slot].seg;
      begin_r.mode      <= i_slot_pulse[arrive_slot].mode;
      begin_r.span      <= i_slot_pulse[arrive_slot].span;
      begin_r.main_min  <= i_slot_pulse[arrive_slot].main_min;
      begin_r.side_max  <= i_slot_pulse[arrive_slot].side_max;
      begin_r.timestamp <= i_ld_data[HDR_TS_LSB+:HDR_TS_W];
      begin_r.seq       <= i_ld_data[HDR_SEQ_LSB+:HDR_SEQ_W];
      begin_r.gen       <= i_slot_pulse[arrive_slot].gen;
    end
    if (arrive_valid && arrive_row != '0) begin
      win_r.slot <= arrive_slot;
      win_r.last <= arrive_row == LD_ROW_W'(ROWS);
      win_r.data <= row_to_beat(i_ld_data);
    end
  end

  assign o_begin_valid = begin_valid_r;
  assign o_begin       = begin_r;
  assign o_win_valid   = win_valid_r;
  assign o_win         = win_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_data_matches_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   tag_valid_r[SEG_RD_LAT-1] |-> i_ld_data_valid);

  a_no_stray_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_ld_data_valid |-> tag_valid_r[SEG_RD_LAT-1]);

  a_load_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ld_start |-> i_slot_active[start_slot]);

  a_rows_after_begin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   arrive_valid && arrive_row != '0 |-> begun_r[arrive_slot]);

  a_row_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   arrive_valid && arrive_row != '0 && !i_slot_release[arrive_slot]
                   |-> !row_valid_r[arrive_slot][WROW_W'(arrive_row-1'b1)]);
`endif

endmodule
