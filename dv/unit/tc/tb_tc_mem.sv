// =============================================================================
// tb_tc_mem.sv : AXI4 read slave with random latency and interleave
// =============================================================================

module tb_tc_mem
  import saw_pkg::*;
  import tb_tc_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_arvalid,
    output logic                         o_arready,
    input  logic        [   TC_ID_W-1:0] i_arid,
    input  logic        [AXI_ADDR_W-1:0] i_araddr,
    input  logic        [           7:0] i_arlen,
    input  logic        [           2:0] i_arsize,
    input  logic        [           1:0] i_arburst,
    output logic                         o_rvalid,
    input  logic                         i_rready,
    output logic        [   TC_ID_W-1:0] o_rid,
    output logic        [AXI_DATA_W-1:0] o_rdata,
    output logic        [           1:0] o_rresp,
    output logic                         o_rlast,
    output int unsigned                  o_protocol_errors
);

  localparam int unsigned IDS = 1 << TC_ID_W;
  localparam int unsigned BEATS = 4;

  typedef struct {
    bit                    active;
    u64_t                  line;
    logic [AXI_DATA_W-1:0] data[BEATS];
    logic [1:0]            resp[BEATS];
    longint unsigned       ready_at;
    int unsigned           beat;
  } burst_t;

  burst_t          burst[IDS];
  longint unsigned now;

  function automatic bit eligible(input int unsigned id);
    return burst[id].active && (burst[id].ready_at <= now) && !hold_all &&
        !hold_line.exists(burst[id].line);
  endfunction

  // ---------------------------------------------------------------------------
  // Address and data channels
  // ---------------------------------------------------------------------------
  // Data is captured when the address is accepted, so a buffer rewritten
  // while its fill is held returns the old contents, as a real fill would.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      now               <= 0;
      o_arready         <= 1'b0;
      o_rvalid          <= 1'b0;
      o_rid             <= '0;
      o_rdata           <= '0;
      o_rresp           <= '0;
      o_rlast           <= 1'b0;
      o_protocol_errors <= 0;
      for (int id = 0; id < IDS; id++) begin
        burst[id].active = 1'b0;
      end
    end else begin
      int unsigned candidates[$];
      now <= now + 1;

      if (i_arvalid && o_arready) begin
        int unsigned id;
        u64_t        line;
        id   = int'(i_arid);
        line = u64_t'(i_araddr) >> 6;
        if (burst[id].active || (i_arlen != 8'd3) || (i_arsize != 3'b100) ||
            (i_arburst != 2'b01) || (i_araddr[5:0] != '0)) begin
          o_protocol_errors <= o_protocol_errors + 1;
        end
        burst[id].active   = 1'b1;
        burst[id].line     = line;
        burst[id].ready_at = now + $urandom_range(latency_max, latency_min);
        burst[id].beat     = 0;
        for (int b = 0; b < BEATS; b++) begin
          burst[id].data[b] = mem_chunk(line * BEATS + b);
          burst[id].resp[b] = RESP_OKAY;
        end
        if (error_line.exists(line)) begin
          burst[id].resp[line%BEATS] = error_line[line];
        end
        ar_count[line] = fills_of(line) + 1;
      end
      o_arready <= ($urandom_range(99) < arready_pct);

      if (o_rvalid && i_rready) begin
        burst[o_rid].beat = burst[o_rid].beat + 1;
        if (burst[o_rid].beat == BEATS) begin
          burst[o_rid].active = 1'b0;
        end
      end

      if (!o_rvalid || i_rready) begin
        candidates.delete();
        for (int id = 0; id < IDS; id++) begin
          if (eligible(id)) begin
            candidates.push_back(id);
          end
        end
        if (candidates.size() != 0) begin
          int unsigned pick;
          pick = candidates[$urandom_range(candidates.size()-1)];
          o_rvalid <= 1'b1;
          o_rid    <= TC_ID_W'(pick);
          o_rdata  <= burst[pick].data[burst[pick].beat];
          o_rresp  <= burst[pick].resp[burst[pick].beat];
          o_rlast  <= (burst[pick].beat == BEATS - 1);
        end else begin
          o_rvalid <= 1'b0;
        end
      end
    end
  end

endmodule
