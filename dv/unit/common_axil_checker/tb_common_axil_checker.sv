// blx_axil_checker: random legal traffic with assertions on, and directed faults seen on its flags
module tb_common_axil_checker;

  localparam int ADDR_W = 12;
  localparam int DATA_W = 32;
  localparam int CYCLES = 6000;
  localparam int WATCHDOG_CYCLES = 20000;

  typedef struct packed {
    logic              awvalid;
    logic              awready;
    logic [ADDR_W-1:0] awaddr;
    logic              wvalid;
    logic              wready;
    logic [DATA_W-1:0] wdata;
    logic              bvalid;
    logic              bready;
    logic [1:0]        bresp;
    logic              arvalid;
    logic              arready;
    logic [ADDR_W-1:0] araddr;
    logic              rvalid;
    logic              rready;
    logic [DATA_W-1:0] rdata;
  } bus_t;

  logic clk;
  logic rst_n;
  bus_t good;
  bus_t bad;
  int   errors;
  logic legal_done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  blx_axil_checker #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_good (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(good.awvalid),
      .s_axil_awready(good.awready),
      .s_axil_awaddr (good.awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (good.wvalid),
      .s_axil_wready (good.wready),
      .s_axil_wdata  (good.wdata),
      .s_axil_wstrb  (4'hf),
      .s_axil_bvalid (good.bvalid),
      .s_axil_bready (good.bready),
      .s_axil_bresp  (good.bresp),
      .s_axil_arvalid(good.arvalid),
      .s_axil_arready(good.arready),
      .s_axil_araddr (good.araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (good.rvalid),
      .s_axil_rready (good.rready),
      .s_axil_rdata  (good.rdata),
      .s_axil_rresp  (2'b00)
  );

  blx_axil_checker #(
      .ADDR_W   (ADDR_W),
      .DATA_W   (DATA_W),
      .ASSERT_ON(1'b0)
  ) u_bad (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(bad.awvalid),
      .s_axil_awready(bad.awready),
      .s_axil_awaddr (bad.awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (bad.wvalid),
      .s_axil_wready (bad.wready),
      .s_axil_wdata  (bad.wdata),
      .s_axil_wstrb  (4'hf),
      .s_axil_bvalid (bad.bvalid),
      .s_axil_bready (bad.bready),
      .s_axil_bresp  (bad.bresp),
      .s_axil_arvalid(bad.arvalid),
      .s_axil_arready(bad.arready),
      .s_axil_araddr (bad.araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (bad.rvalid),
      .s_axil_rready (bad.rready),
      .s_axil_rdata  (bad.rdata),
      .s_axil_rresp  (2'b00)
  );

  // Legal bus: a random master and a slave that answers only what it has accepted
  int aw_taken;
  int w_taken;
  int ar_taken;
  int writes_done;
  int reads_done;

  initial begin
    good = '0;
    rst_n = 1'b0;
    legal_done = 1'b0;
    aw_taken = 0;
    w_taken = 0;
    ar_taken = 0;
    writes_done = 0;
    reads_done = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Bookkeeping for the transfers of the edge just passed
      if (good.awvalid && good.awready) aw_taken++;
      if (good.wvalid && good.wready) w_taken++;
      if (good.arvalid && good.arready) ar_taken++;
      if (good.bvalid && good.bready) begin
        writes_done++;
        good.bvalid = 1'b0;
      end
      if (good.rvalid && good.rready) begin
        reads_done++;
        good.rvalid = 1'b0;
      end

      // Master
      if (!good.awvalid || good.awready) begin
        good.awvalid = $urandom_range(0, 3) == 0;
        good.awaddr  = ADDR_W'($urandom());
      end
      if (!good.wvalid || good.wready) begin
        good.wvalid = $urandom_range(0, 3) == 0;
        good.wdata  = $urandom();
      end
      if (!good.arvalid || good.arready) begin
        good.arvalid = $urandom_range(0, 3) == 0;
        good.araddr  = ADDR_W'($urandom());
      end
      good.bready  = $urandom_range(0, 2) != 0;
      good.rready  = $urandom_range(0, 2) != 0;

      // Slave
      good.awready = $urandom_range(0, 1) == 0;
      good.wready  = $urandom_range(0, 1) == 0;
      good.arready = $urandom_range(0, 1) == 0;
      if (!good.bvalid && aw_taken > writes_done && w_taken > writes_done) begin
        good.bvalid = $urandom_range(0, 1) == 0;
      end
      if (!good.rvalid && ar_taken > reads_done) begin
        good.rvalid = $urandom_range(0, 1) == 0;
        good.rdata  = $urandom();
      end
      @(negedge clk);
    end
    good = '0;
    legal_done = 1'b1;
  end

  // Directed faults on the second bus, each checked in its own cycle
  task automatic expect_flags(input string name, input logic early, input logic unexpected,
                              input logic dropped);
    @(posedge clk);
    if (u_bad.response_early !== early || u_bad.response_unexpected !== unexpected ||
        u_bad.u_aw.valid_dropped !== dropped) begin
      errors++;
      $error("%s: early %b unexpected %b dropped %b, expected %b %b %b", name, u_bad.response_early,
             u_bad.response_unexpected, u_bad.u_aw.valid_dropped, early, unexpected, dropped);
    end
    @(negedge clk);
  endtask

  initial begin
    errors = 0;
    bad = '0;
    wait (rst_n);
    @(negedge clk);

    bad.bvalid = 1'b1;
    expect_flags("response with nothing accepted", 1'b1, 1'b0, 1'b0);
    bad.bvalid  = 1'b0;

    bad.awvalid = 1'b1;
    bad.awready = 1'b1;
    expect_flags("address accepted", 1'b0, 1'b0, 1'b0);
    bad = '0;
    bad.bvalid = 1'b1;
    expect_flags("response without data", 1'b1, 1'b0, 1'b0);
    bad.bvalid = 1'b0;

    bad.wvalid = 1'b1;
    bad.wready = 1'b1;
    bad.bvalid = 1'b1;
    expect_flags("response in the data cycle", 1'b1, 1'b0, 1'b0);
    bad = '0;
    bad.bvalid = 1'b1;
    bad.bready = 1'b1;
    expect_flags("response after both halves", 1'b0, 1'b0, 1'b0);
    bad = '0;

    bad.rvalid = 1'b1;
    expect_flags("read data without address", 1'b0, 1'b1, 1'b0);
    bad.rvalid  = 1'b0;
    bad.arvalid = 1'b1;
    bad.arready = 1'b1;
    expect_flags("read address accepted", 1'b0, 1'b0, 1'b0);
    bad = '0;
    bad.rvalid = 1'b1;
    bad.rready = 1'b1;
    expect_flags("read data after address", 1'b0, 1'b0, 1'b0);
    bad = '0;

    bad.awvalid = 1'b1;
    expect_flags("address stalled", 1'b0, 1'b0, 1'b0);
    bad.awvalid = 1'b0;
    expect_flags("address withdrawn", 1'b0, 1'b0, 1'b1);

    wait (legal_done);
    $display("%0d writes and %0d reads on the legal bus, %0d errors", writes_done, reads_done,
             errors);
    if (errors == 0 && writes_done > CYCLES / 20 && reads_done > CYCLES / 20) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
