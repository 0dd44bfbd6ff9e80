// =============================================================================
// saw_tb_pkg.sv : top-level testbench classes
// =============================================================================

package saw_tb_pkg;
  import saw_pkg::*;

  typedef logic [31:0] word_t;
  typedef word_t record_t[8];
  typedef logic [AXI_ADDR_W-1:0] axi_addr_t;

  localparam int RESP_ABORTED = -1;
  localparam int unsigned FAIL_PRINT_LIMIT = 200;

  // ---------------------------------------------------------------------------
  // Check counters
  // ---------------------------------------------------------------------------
  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;

  function automatic void check_pass();
    checks_passed++;
  endfunction

  function automatic void check_fail(string message);
    checks_failed++;
    if (checks_failed <= FAIL_PRINT_LIMIT) $display("[%0t] FAIL %s", $time, message);
  endfunction

  function automatic void check(bit condition, string message);
    if (condition) check_pass();
    else check_fail(message);
  endfunction

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h008;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h00C;
  localparam logic [15:0] REG_DQ_BASE_LO = 16'h020;
  localparam logic [15:0] REG_DQ_BASE_HI = 16'h024;
  localparam logic [15:0] REG_DQ_SIZE = 16'h028;
  localparam logic [15:0] REG_DQ_PROD = 16'h02C;
  localparam logic [15:0] REG_CQ_BASE_LO = 16'h040;
  localparam logic [15:0] REG_CQ_BASE_HI = 16'h044;
  localparam logic [15:0] REG_CQ_SIZE = 16'h048;
  localparam logic [15:0] REG_CQ_PROD = 16'h04C;
  localparam logic [15:0] REG_CQ_CONS = 16'h050;

  function automatic logic [15:0] site_reg(int site, logic [15:0] offset);
    return 16'(32'h1000 * (site + 1)) + offset;
  endfunction

  `include "saw_tb_axis_source.svh"
  `include "saw_tb_axil_master.svh"
  `include "saw_tb_axi_memory.svh"
  `include "saw_tb_scoreboard.svh"
  `include "saw_tb_host.svh"

endpackage
