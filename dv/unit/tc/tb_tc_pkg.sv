// =============================================================================
// tb_tc_pkg.sv : memory image and fill controls for the cache test
// =============================================================================

package tb_tc_pkg;

  import saw_pkg::*;

  typedef longint unsigned u64_t;

  // ---------------------------------------------------------------------------
  // Memory image
  // ---------------------------------------------------------------------------
  // Every 16-byte chunk holds a hash of its address and of the version of its
  // 4 KiB page. Rewriting a template buffer is a version bump of its pages.
  int unsigned page_version[u64_t];

  // ---------------------------------------------------------------------------
  // Fill controls shared with the memory model
  // ---------------------------------------------------------------------------
  int unsigned ar_count[u64_t];
  bit hold_line[u64_t];
  bit hold_all = 1'b0;
  logic [1:0] error_line[u64_t];
  int unsigned latency_min = 2;
  int unsigned latency_max = 30;
  int unsigned arready_pct = 70;

  function automatic logic [31:0] mix32(input logic [63:0] value);
    logic [63:0] x;
    x = value + 64'h9E37_79B9_7F4A_7C15;
    x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
    x = x ^ (x >> 31);
    return x[31:0];
  endfunction

  function automatic logic [AXI_DATA_W-1:0] mem_chunk(input u64_t chunk);
    u64_t                  page;
    logic [          31:0] version;
    logic [AXI_DATA_W-1:0] data;
    page    = chunk >> 8;
    version = page_version.exists(page) ? page_version[page] : 0;
    for (int k = 0; k < AXI_DATA_W / 32; k++) begin
      data[32*k+:32] = mix32({chunk[53:0], 2'(k), 8'(version)});
    end
    return data;
  endfunction

  function automatic row_t mem_row(input beat_addr_t beat);
    u64_t chunk;
    chunk = u64_t'(beat) * 2;
    return {mem_chunk(chunk + 1), mem_chunk(chunk)};
  endfunction

  function automatic void rewrite_lines(input u64_t first_line, input int unsigned lines);
    bit done[u64_t];
    for (int unsigned k = 0; k < lines; k++) begin
      u64_t page;
      page = (first_line + k) >> 6;
      if (!done.exists(page)) begin
        done[page] = 1'b1;
        page_version[page] = (page_version.exists(page) ? page_version[page] : 0) + 1;
      end
    end
  endfunction

  function automatic int unsigned fills_of(input u64_t line);
    return ar_count.exists(line) ? ar_count[line] : 0;
  endfunction

endpackage
