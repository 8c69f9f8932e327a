// Work for the testbench loop once a write has taken effect in the block, a number of cycles
// after its write cycle (the cycle that completes the later of its AW and W handshakes)
virtual class blx_write_hook;
  int delay;
  longint write_cycle;
  pure virtual function void landed();
endclass

// Channel order and gaps of one access. The order is drawn as a plain roll and set in
// post_randomize, because Verilator draws a conditional inside a constraint unlike the simulator.
class blx_axil_timing;
  typedef enum int {
    AW_FIRST = 0,
    W_FIRST  = 1,
    TOGETHER = 2
  } order_e;

  rand int unsigned order_roll;
  rand int unsigned lag;
  rand int unsigned response_gap;
  order_e order;
  int aw_delay;
  int w_delay;

  constraint c_order {order_roll inside {[0 : 2]};}
  constraint c_gaps {
    lag inside {[1 : 2]};
    response_gap inside {[0 : 2]};
  }

  function void post_randomize();
    order = order_e'(order_roll);
    aw_delay = (order == W_FIRST) ? int'(lag) : 0;
    w_delay = (order == AW_FIRST) ? int'(lag) : 0;
  endfunction
endclass

// One AXI4-Lite access. Without a timing it presents AW and W together and takes its response
// at once, which tests that aim a write at one cycle rely on.
class blx_axil_txn;
  bit write;
  bit [AXIL_ADDR_W-1:0] addr;
  bit [AXIL_DATA_W-1:0] data;
  bit [3:0] strb;
  bit [1:0] resp;
  longint issue_cycle;
  longint addr_cycle;
  longint data_cycle;
  longint done_cycle;
  std::mailbox #(blx_axil_txn) done;
  blx_write_hook hook;
  blx_axil_timing timing;

  function new(bit write, bit [AXIL_ADDR_W-1:0] addr, bit [AXIL_DATA_W-1:0] data);
    this.write = write;
    this.addr = addr;
    this.data = data;
    strb = 4'hf;
    addr_cycle = -1;
    data_cycle = -1;
    done = new(1);
  endfunction
endclass

// AXI4-Lite master with one write and one read in flight at a time
class blx_axil_driver;
  virtual blx_axil_if vif;
  std::mailbox #(blx_axil_txn) write_queue;
  std::mailbox #(blx_axil_txn) read_queue;
  blx_axil_txn write_txn;
  blx_axil_txn read_txn;
  bit aw_pending;
  bit w_pending;
  bit ar_pending;
  int aw_wait;
  int w_wait;
  int b_wait;
  int r_wait;
  int accesses;
  int order_count[3];
  blx_write_hook hooks_due[$];

  function new(virtual blx_axil_if vif);
    this.vif = vif;
    write_queue = new();
    read_queue = new();
  endfunction

  // Outstanding accesses die with a reset and complete with resp 'x
  function void reset();
    if (write_txn != null) begin
      write_txn.resp = 2'bxx;
      void'(write_txn.done.try_put(write_txn));
    end
    if (read_txn != null) begin
      read_txn.resp = 2'bxx;
      void'(read_txn.done.try_put(read_txn));
    end
    write_txn = null;
    read_txn  = null;
    hooks_due.delete();
    aw_pending = 0;
    w_pending  = 0;
    ar_pending = 0;
    aw_wait    = 0;
    w_wait     = 0;
    b_wait     = 0;
    r_wait     = 0;
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready  <= 1'b0;
    vif.rready  <= 1'b0;
    vif.awprot  <= '0;
    vif.arprot  <= '0;
  endfunction

  function void observe(longint cycle);
    bit write_open;
    bit read_open;
    run_hooks(cycle);
    write_open = aw_pending || w_pending;
    read_open  = ar_pending;
    if (write_txn != null) begin
      if (write_open && vif.bvalid === 1'b1)
        $error("AXI4-Lite: write response before the address and data were accepted");
      if (aw_pending && vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        aw_pending = 0;
        write_txn.addr_cycle = cycle;
      end
      if (w_pending && vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
        w_pending = 0;
        write_txn.data_cycle = cycle;
      end
      if (write_open && !aw_pending && !w_pending && write_txn.hook != null) begin
        write_txn.hook.write_cycle = cycle;
        hooks_due.push_back(write_txn.hook);
        run_hooks(cycle);
      end
      if (!write_open && vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
        write_txn.resp = vif.bresp;
        write_txn.done_cycle = cycle;
        void'(write_txn.done.try_put(write_txn));
        write_txn = null;
        accesses++;
      end
    end else if (vif.bvalid === 1'b1) begin
      $error("AXI4-Lite: write response with no write outstanding");
    end
    if (read_txn != null) begin
      if (read_open && vif.rvalid === 1'b1)
        $error("AXI4-Lite: read data before the address was accepted");
      if (read_open && vif.arready === 1'b1) begin
        ar_pending = 0;
        read_txn.addr_cycle = cycle;
      end else if (!read_open && vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
        read_txn.data = vif.rdata;
        read_txn.resp = vif.rresp;
        read_txn.done_cycle = cycle;
        void'(read_txn.done.try_put(read_txn));
        read_txn = null;
        accesses++;
      end
    end else if (vif.rvalid === 1'b1) begin
      $error("AXI4-Lite: read data with no read outstanding");
    end
  endfunction

  function void run_hooks(longint cycle);
    for (int i = 0; i < hooks_due.size(); i++) begin
      if (hooks_due[i].write_cycle + hooks_due[i].delay <= cycle) begin
        hooks_due[i].landed();
        hooks_due.delete(i);
        i--;
      end
    end
  endfunction

  // A channel's wait counts down the cycles before its valid rises, and a response's wait the
  // cycles of a raised valid for which its ready stays low
  function void drive(longint cycle);
    if (write_txn == null && write_queue.try_get(write_txn)) begin
      write_txn.issue_cycle = cycle;
      aw_pending = 1;
      w_pending = 1;
      aw_wait = 0;
      w_wait = 0;
      b_wait = 0;
      if (write_txn.timing != null) begin
        aw_wait = write_txn.timing.aw_delay;
        w_wait  = write_txn.timing.w_delay;
        b_wait  = int'(write_txn.timing.response_gap);
        order_count[write_txn.timing.order]++;
      end
    end else begin
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
      if (vif.bvalid === 1'b1 && b_wait > 0) b_wait--;
    end
    if (read_txn == null && read_queue.try_get(read_txn)) begin
      read_txn.issue_cycle = cycle;
      ar_pending = 1;
      r_wait = (read_txn.timing != null) ? int'(read_txn.timing.response_gap) : 0;
    end else if (vif.rvalid === 1'b1 && r_wait > 0) begin
      r_wait--;
    end
    vif.awvalid <= aw_pending && aw_wait == 0;
    vif.wvalid  <= w_pending && w_wait == 0;
    vif.bready  <= b_wait == 0;
    vif.arvalid <= ar_pending;
    vif.rready  <= r_wait == 0;
    if (write_txn != null) begin
      vif.awaddr <= write_txn.addr;
      vif.wdata  <= write_txn.data;
      vif.wstrb  <= write_txn.strb;
    end
    if (read_txn != null) vif.araddr <= read_txn.addr;
  endfunction

  // With drawn clear an access has no timing, for tests that need it shown at a known cycle
  task write(bit [AXIL_ADDR_W-1:0] addr, bit [AXIL_DATA_W-1:0] data, output bit [1:0] resp,
             input blx_write_hook hook = null, input bit drawn = 1);
    blx_axil_txn txn;
    blx_axil_txn finished;
    txn = new(1'b1, addr, data);
    txn.hook = hook;
    if (drawn) txn.timing = draw_timing();
    write_queue.put(txn);
    txn.done.get(finished);
    resp = finished.resp;
  endtask

  task read(bit [AXIL_ADDR_W-1:0] addr, output bit [AXIL_DATA_W-1:0] data, output bit [1:0] resp,
            input bit drawn = 1);
    longint read_cycle;
    read_at(addr, data, resp, read_cycle, drawn);
  endtask

  // Also gives the read cycle, the one after the AR handshake, in which the register is sampled
  task read_at(bit [AXIL_ADDR_W-1:0] addr, output bit [AXIL_DATA_W-1:0] data, output bit [1:0] resp,
               output longint read_cycle, input bit drawn = 1);
    blx_axil_txn txn;
    blx_axil_txn finished;
    txn = new(1'b0, addr, '0);
    if (drawn) txn.timing = draw_timing();
    read_queue.put(txn);
    txn.done.get(finished);
    data = finished.data;
    resp = finished.resp;
    read_cycle = finished.addr_cycle + 1;
  endtask

  // Drawn outside the constructor, which Verilator 5.052 would leave at zero
  function blx_axil_timing draw_timing();
    blx_axil_timing timing;
    timing = new();
    if (!timing.randomize()) $fatal(1, "AXI4-Lite: no channel timing");
    return timing;
  endfunction

  function void report();
    $display("[axil] %0d accesses, writes with AW first %0d, W first %0d, together %0d", accesses,
             order_count[blx_axil_timing::AW_FIRST], order_count[blx_axil_timing::W_FIRST],
             order_count[blx_axil_timing::TOGETHER]);
  endfunction
endclass
