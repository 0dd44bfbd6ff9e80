// =============================================================================
// saw_tb_axi_memory.svh : host memory behind both AXI4 masters
// =============================================================================

typedef struct {
  int unsigned     serial;
  logic [3:0]      id;
  axi_addr_t       addr;
  int unsigned     len;
  int unsigned     beat;
  logic [1:0]      resp;
  longint unsigned ready_at;
} saw_tb_burst_t;

typedef struct {
  logic [AXI_DATA_W-1:0] data;
  logic [AXI_STRB_W-1:0] strb;
  logic                  last;
} saw_tb_wbeat_t;

typedef struct {
  axi_addr_t  low;
  axi_addr_t  high;
  logic [1:0] resp;
} saw_tb_err_range_t;

typedef struct {
  axi_addr_t   low;
  axi_addr_t   high;
  int unsigned extra;
} saw_tb_slow_range_t;

typedef struct {
  int        site;
  axi_addr_t low;
  axi_addr_t high;
} saw_tb_watch_t;

// =============================================================================
// Storage, latency and error settings
// =============================================================================
class saw_tb_axi_memory;

  virtual saw_tb_sys_if sys;

  logic [AXI_DATA_W-1:0] beats[logic [AXI_ADDR_W-5:0]];
  saw_tb_err_range_t errors[$];
  saw_tb_slow_range_t slow[$];

  int unsigned lat_min = 4;
  int unsigned lat_max = 40;
  int unsigned stall_pct = 0;
  bit interleave = 0;

  function new(virtual saw_tb_sys_if system);
    sys = system;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] peek(axi_addr_t addr);
    logic [AXI_ADDR_W-5:0] key;
    key = addr[AXI_ADDR_W-1:4];
    return beats.exists(key) ? beats[key] : '0;
  endfunction

  function automatic void poke(axi_addr_t addr, logic [AXI_DATA_W-1:0] data,
                               logic [AXI_STRB_W-1:0] strb = '1);
    logic [AXI_DATA_W-1:0] merged;
    merged = peek(addr);
    for (int b = 0; b < AXI_STRB_W; b++) begin
      if (strb[b]) merged[8*b+:8] = data[8*b+:8];
    end
    beats[addr[AXI_ADDR_W-1:4]] = merged;
  endfunction

  function automatic word_t peek32(axi_addr_t addr);
    logic [AXI_DATA_W-1:0] beat;
    beat = peek(addr);
    return beat[32*addr[3:2]+:32];
  endfunction

  function automatic void poke32(axi_addr_t addr, word_t value);
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    data = '0;
    strb = '0;
    data[32*addr[3:2]+:32] = value;
    strb[4*addr[3:2]+:4] = 4'hF;
    poke(addr, data, strb);
  endfunction

  function automatic int unsigned extra_at(axi_addr_t addr);
    foreach (slow[i]) begin
      if (addr >= slow[i].low && addr < slow[i].high) return slow[i].extra;
    end
    return 0;
  endfunction

  function automatic logic [1:0] resp_at(axi_addr_t addr);
    foreach (errors[i]) begin
      if (addr >= errors[i].low && addr < errors[i].high) return errors[i].resp;
    end
    return RESP_OKAY;
  endfunction

  function automatic longint unsigned latency();
    return longint'($urandom_range(lat_max, lat_min));
  endfunction

  function automatic bit stall();
    return $urandom_range(99) < stall_pct;
  endfunction

  // Lines of "address data" in hex, 16-byte beats
  function automatic void load(string file);
    int fd;
    int rc;
    axi_addr_t addr;
    logic [AXI_DATA_W-1:0] data;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      check_fail($sformatf("cannot open memory image %s", file));
      return;
    end
    forever begin
      rc = $fscanf(fd, "%h %h", addr, data);
      if (rc != 2) break;
      beats[addr[AXI_ADDR_W-1:4]] = data;
    end
    $fclose(fd);
  endfunction

endclass

// =============================================================================
// Read channel of one master
// =============================================================================
class saw_tb_axi_read_port;

  virtual saw_tb_axi_if vif;
  saw_tb_axi_memory mem;
  string name;

  saw_tb_burst_t pending[$];
  int unsigned serial_next;

  // Address log and added latency of this port, with the cycles of each
  // address and last data beat by burst serial
  axi_addr_t ar_log[$];
  int unsigned ar_serial[$];
  longint unsigned ar_at[int unsigned];
  longint unsigned last_at[int unsigned];
  int unsigned lat_extra = 0;

  bit showing;
  int unsigned shown_serial;

  function new(virtual saw_tb_axi_if bus, saw_tb_axi_memory memory, string label);
    vif  = bus;
    mem  = memory;
    name = label;
  endfunction

  task reset();
    pending.delete();
    showing = 0;
    vif.arready <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.rid     <= '0;
    vif.rdata   <= '0;
    vif.rresp   <= '0;
    vif.rlast   <= 1'b0;
  endtask

  task run();
    reset();
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  function automatic int find(int unsigned serial);
    foreach (pending[i]) if (pending[i].serial == serial) return i;
    return -1;
  endfunction

  task step();
    saw_tb_burst_t burst;
    int candidates[$];
    int chosen;
    axi_addr_t addr;

    if (!vif.rst_n) begin
      reset();
      return;
    end

    // Address
    if (vif.arvalid && vif.arready) begin
      burst.serial = serial_next++;
      burst.id = vif.arid;
      burst.addr = vif.araddr;
      burst.len = int'(vif.arlen);
      burst.beat = 0;
      burst.resp = RESP_OKAY;
      burst.ready_at = mem.sys.cycle + mem.latency() + lat_extra + mem.extra_at(burst.addr);
      pending.push_back(burst);
      ar_log.push_back(burst.addr);
      ar_serial.push_back(burst.serial);
      ar_at[burst.serial] = mem.sys.cycle;
    end
    vif.arready <= !mem.stall();

    // Data
    if (showing && vif.rvalid && vif.rready) begin
      chosen = find(shown_serial);
      pending[chosen].beat++;
      if (pending[chosen].beat > pending[chosen].len) begin
        last_at[pending[chosen].serial] = mem.sys.cycle;
        pending.delete(chosen);
      end
      showing = 0;
    end
    if (showing) return;

    // Oldest burst of each ID, once its latency has passed
    foreach (pending[i]) begin
      bit younger;
      younger = 0;
      for (int j = 0; j < i; j++) if (pending[j].id == pending[i].id) younger = 1;
      if (!younger && pending[i].ready_at <= mem.sys.cycle) begin
        if (!mem.interleave && pending[i].beat > 0) begin
          candidates.delete();
          candidates.push_back(i);
          break;
        end
        candidates.push_back(i);
      end
    end
    if (candidates.size() == 0 || mem.stall()) begin
      vif.rvalid <= 1'b0;
      return;
    end
    chosen = mem.interleave ? candidates[$urandom_range(candidates.size()-1)] : candidates[0];
    addr   = pending[chosen].addr + axi_addr_t'(16 * pending[chosen].beat);
    vif.rvalid <= 1'b1;
    vif.rid <= pending[chosen].id;
    vif.rresp <= mem.resp_at(addr);
    vif.rdata <= (mem.resp_at(
        addr
    ) == RESP_OKAY) ? mem.peek(
        addr
    ) : {(AXI_DATA_W / 32) {32'hDEAD_BEEF}};
    vif.rlast <= (pending[chosen].beat == pending[chosen].len);
    showing = 1;
    shown_serial = pending[chosen].serial;
  endtask

endclass

// =============================================================================
// Write channels of the ring master
// =============================================================================
class saw_tb_axi_write_port;

  virtual saw_tb_axi_if vif;
  saw_tb_axi_memory mem;

  saw_tb_burst_t addresses[$];
  saw_tb_wbeat_t data_beats[$];
  saw_tb_burst_t responses[$];
  bit showing;
  saw_tb_burst_t shown;

  // Address and data ready held low by the test
  bit hold_aw = 0;
  bit hold_w = 0;
  longint unsigned held_cycles = 0;

  // Completed record writes, for the ring checks
  saw_tb_watch_t watches[$];
  int unsigned okay_count[int];
  longint unsigned done_cycle[axi_addr_t];

  // First cycle of each write address offered, and the writes still open
  // then, for the timing checks
  longint unsigned offer_cycle[axi_addr_t];
  int unsigned offer_open[axi_addr_t];
  bit aw_waiting;
  int unsigned open_writes;

  function new(virtual saw_tb_axi_if bus, saw_tb_axi_memory memory);
    vif = bus;
    mem = memory;
  endfunction

  task reset();
    addresses.delete();
    data_beats.delete();
    responses.delete();
    showing = 0;
    aw_waiting = 0;
    open_writes = 0;
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.bid     <= '0;
    vif.bresp   <= '0;
  endtask

  function automatic void watch(int site, axi_addr_t low, axi_addr_t high);
    saw_tb_watch_t entry;
    foreach (watches[i]) begin
      if (watches[i].site == site) begin
        watches.delete(i);
        break;
      end
    end
    entry.site = site;
    entry.low  = low;
    entry.high = high;
    watches.push_back(entry);
    okay_count[site] = 0;
  endfunction

  function automatic void unwatch_all();
    watches.delete();
  endfunction

  task run();
    reset();
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  task step();
    saw_tb_burst_t burst;
    saw_tb_wbeat_t beat;
    axi_addr_t addr;
    logic [1:0] resp;
    int chosen;

    if (!vif.rst_n) begin
      reset();
      return;
    end

    // Address and data
    if (vif.awvalid && !aw_waiting) begin
      offer_cycle[vif.awaddr] = mem.sys.cycle;
      offer_open[vif.awaddr]  = open_writes;
    end
    aw_waiting = vif.awvalid && !vif.awready;
    if (vif.awvalid && vif.awready) begin
      open_writes++;
      burst.serial = 0;
      burst.id = vif.awid;
      burst.addr = vif.awaddr;
      burst.len = int'(vif.awlen);
      burst.beat = 0;
      burst.resp = RESP_OKAY;
      burst.ready_at = 0;
      addresses.push_back(burst);
    end
    if (vif.wvalid && vif.wready) begin
      beat.data = vif.wdata;
      beat.strb = vif.wstrb;
      beat.last = vif.wlast;
      data_beats.push_back(beat);
    end
    if ((hold_aw && vif.awvalid && !vif.awready) || (hold_w && vif.wvalid && !vif.wready)) begin
      held_cycles++;
    end
    vif.awready <= !hold_aw && !mem.stall();
    vif.wready  <= !hold_w && !mem.stall();

    while (addresses.size() > 0 && data_beats.size() > 0) begin
      beat = data_beats.pop_front();
      addr = addresses[0].addr + axi_addr_t'(16 * addresses[0].beat);
      resp = mem.resp_at(addr);
      if (resp == RESP_OKAY) mem.poke(addr, beat.data, beat.strb);
      else addresses[0].resp = resp;
      if (beat.last != (addresses[0].beat == addresses[0].len)) begin
        check_fail(
            $sformatf(
            "WLAST wrong at beat %0d of the write to %h", addresses[0].beat, addresses[0].addr));
      end
      if (addresses[0].beat == addresses[0].len) begin
        burst = addresses.pop_front();
        burst.ready_at = mem.sys.cycle + mem.latency();
        responses.push_back(burst);
      end else begin
        addresses[0].beat++;
      end
    end

    // Response
    if (showing && vif.bvalid && vif.bready) begin
      if (shown.resp == RESP_OKAY) begin
        foreach (watches[i]) begin
          if (shown.addr >= watches[i].low && shown.addr < watches[i].high) begin
            okay_count[watches[i].site]++;
          end
        end
      end
      done_cycle[shown.addr] = mem.sys.cycle;
      open_writes--;
      showing = 0;
    end
    if (showing) return;

    chosen = -1;
    foreach (responses[i]) begin
      bit younger;
      younger = 0;
      for (int j = 0; j < i; j++) if (responses[j].id == responses[i].id) younger = 1;
      if (!younger && responses[i].ready_at <= mem.sys.cycle) begin
        chosen = i;
        break;
      end
    end
    if (chosen < 0 || mem.stall()) begin
      vif.bvalid <= 1'b0;
      return;
    end
    shown = responses[chosen];
    responses.delete(chosen);
    showing = 1;
    vif.bvalid <= 1'b1;
    vif.bid <= shown.id;
    vif.bresp <= shown.resp;
  endtask

endclass
