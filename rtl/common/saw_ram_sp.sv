// =============================================================================
// saw_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module saw_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // ---------------------------------------------------------------------------
  // Array
  // ---------------------------------------------------------------------------
  // Read data is registered, one cycle after the enable, and holds until the
  // next read. A write returns no read data. The macro has no reset, so the
  // array starts unknown in simulation as it does in silicon.
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // The layout flow defines SAW_ASAP7_MACROS. A shape with a macro maps to it,
  // and any other array above 4,096 bits stops elaboration, because the flow
  // would otherwise build it from flops.
`ifdef SAW_ASAP7_MACROS
  localparam bit USE_MACROS = 1'b1;
`else
  localparam bit USE_MACROS = 1'b0;
`endif
  localparam bit MACRO_256X256 = USE_MACROS && (DEPTH == 256) && (WIDTH == 256);

  if (MACRO_256X256) begin : g_macro
`ifdef SAW_ASAP7_MACROS
    fakeram7_256x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
`endif
  end else begin : g_model
    if (USE_MACROS && (DEPTH * WIDTH > 4096)) begin : g_no_macro
      $error("saw_ram_sp: no ASAP7 macro for %0d x %0d", DEPTH, WIDTH);
    end

    // Behavioural model
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "saw_ram_sp: DEPTH below 2");
  end

  a_addr_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));
`endif

endmodule
