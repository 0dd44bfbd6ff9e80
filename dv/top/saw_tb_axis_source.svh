// =============================================================================
// saw_tb_axis_source.svh : capture stream source for one port
// =============================================================================

class saw_tb_axis_source;

  virtual saw_tb_axis_if vif;
  int port;

  logic [TDATA_W-1:0] beats[int unsigned];
  int unsigned length;
  int unsigned index;
  int unsigned gap_pct;
  bit armed;
  bit check_ready;

  // Nonzero replays the loaded beats with this period, without end
  int unsigned period;

  // Index and cycle of the first beat taken after each load
  virtual saw_tb_sys_if sys;
  int unsigned load_index[$];
  longint unsigned load_cycle[$];
  int unsigned load_gaps[$];
  bit load_seen;

  function new(virtual saw_tb_axis_if bus, int number);
    vif  = bus;
    port = number;
  endfunction

  // Beats not listed in the file are zero; numbering continues the port's count
  task load(string file, int unsigned gaps);
    int fd;
    int rc;
    int unsigned first;
    int unsigned lines;
    int unsigned beat;
    logic [TDATA_W-1:0] data;

    beats.delete();
    armed = 0;
    period = 0;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      check_fail($sformatf("port %0d: cannot open %s", port, file));
      return;
    end
    rc = $fscanf(fd, "%d %d %d", first, length, lines);
    if (rc != 3) begin
      check_fail($sformatf("port %0d: bad header in %s", port, file));
      $fclose(fd);
      return;
    end
    for (int unsigned i = 0; i < lines; i++) begin
      rc = $fscanf(fd, "%h %h", beat, data);
      if (rc != 2) begin
        check_fail($sformatf("port %0d: bad line %0d in %s", port, i, file));
        break;
      end
      beats[beat] = data;
    end
    $fclose(fd);

    index = first;
    gap_pct = gaps;
    check_ready = 0;
    armed = 1;
    load_seen = 0;
    present();
  endtask

  function automatic logic [TDATA_W-1:0] beat_at(int unsigned i);
    if (period != 0) i = i % period;
    return beats.exists(i) ? beats[i] : '0;
  endfunction

  task present();
    if (armed && index < length) begin
      vif.tvalid <= 1'b1;
      vif.tdata  <= beat_at(index);
    end else begin
      vif.tvalid <= 1'b0;
    end
  endtask

  task stop();
    armed = 0;
    check_ready = 0;
    vif.tvalid <= 1'b0;
  endtask

  function automatic bit done();
    return index >= length;
  endfunction

  task run();
    vif.tvalid <= 1'b0;
    vif.tdata  <= '0;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  task step();
    bit taken;
    taken = vif.tvalid && vif.tready;
    if (check_ready && vif.tvalid && !vif.tready) begin
      check_fail($sformatf("port %0d held TREADY low at beat %0d", port, index));
    end
    if (taken && armed && !load_seen && sys != null) begin
      load_index.push_back(index);
      load_cycle.push_back(sys.cycle);
      load_gaps.push_back(gap_pct);
      load_seen = 1;
    end
    if (taken) index++;

    // A presented beat stays until it is taken
    if (armed && vif.tvalid && !taken) return;

    if (armed && index < length && $urandom_range(99) >= gap_pct) present();
    else vif.tvalid <= 1'b0;
  endtask

endclass
