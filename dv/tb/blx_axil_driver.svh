// Work for the testbench loop once a write has taken effect in the block, a number of cycles
// after its write cycle (the cycle that completes the later of its AW and W handshakes)
virtual class blx_write_hook;
  int delay;
  longint write_cycle;
  pure virtual function void landed();
endclass

// One AXI4-Lite access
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
  int accesses;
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
    write_txn  = null;
    read_txn   = null;
    hooks_due.delete();
    aw_pending = 0;
    w_pending  = 0;
    ar_pending = 0;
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
      if (aw_pending && vif.awready === 1'b1) begin
        aw_pending = 0;
        write_txn.addr_cycle = cycle;
      end
      if (w_pending && vif.wready === 1'b1) begin
        w_pending = 0;
        write_txn.data_cycle = cycle;
      end
      if (write_open && !aw_pending && !w_pending && write_txn.hook != null) begin
        write_txn.hook.write_cycle = cycle;
        hooks_due.push_back(write_txn.hook);
        run_hooks(cycle);
      end
      if (!write_open && vif.bvalid === 1'b1) begin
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
      end else if (!read_open && vif.rvalid === 1'b1) begin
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

  function void drive(longint cycle);
    if (write_txn == null && write_queue.try_get(write_txn)) begin
      write_txn.issue_cycle = cycle;
      aw_pending = 1;
      w_pending = 1;
    end
    if (read_txn == null && read_queue.try_get(read_txn)) begin
      read_txn.issue_cycle = cycle;
      ar_pending = 1;
    end
    vif.awvalid <= aw_pending;
    vif.wvalid  <= w_pending;
    vif.bready  <= 1'b1;
    vif.arvalid <= ar_pending;
    vif.rready  <= 1'b1;
    if (write_txn != null) begin
      vif.awaddr <= write_txn.addr;
      vif.wdata  <= write_txn.data;
      vif.wstrb  <= write_txn.strb;
    end
    if (read_txn != null) vif.araddr <= read_txn.addr;
  endfunction

  task write(bit [AXIL_ADDR_W-1:0] addr, bit [AXIL_DATA_W-1:0] data, output bit [1:0] resp,
             input blx_write_hook hook = null);
    blx_axil_txn txn;
    blx_axil_txn finished;
    txn = new(1'b1, addr, data);
    txn.hook = hook;
    write_queue.put(txn);
    txn.done.get(finished);
    resp = finished.resp;
  endtask

  task read(bit [AXIL_ADDR_W-1:0] addr, output bit [AXIL_DATA_W-1:0] data, output bit [1:0] resp);
    longint addr_cycle;
    read_at(addr, data, resp, addr_cycle);
  endtask

  // Also gives the cycle of the AR handshake, in which the register is sampled
  task read_at(bit [AXIL_ADDR_W-1:0] addr, output bit [AXIL_DATA_W-1:0] data, output bit [1:0] resp,
               output longint addr_cycle);
    blx_axil_txn txn;
    blx_axil_txn finished;
    txn = new(1'b0, addr, '0);
    read_queue.put(txn);
    txn.done.get(finished);
    data = finished.data;
    resp = finished.resp;
    addr_cycle = finished.addr_cycle;
  endtask
endclass
