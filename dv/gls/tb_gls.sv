// Reset check of the synthesized netlist, started from unknown register values.
module tb_gls #(
    parameter int unsigned LAYERS = 4,
    parameter int unsigned SEGS_PER_LINK = 16,
    parameter int unsigned EVENTS = 4
);

  localparam int unsigned LINKS = 2 * LAYERS;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned IdleCycles = 64;
  localparam int unsigned WatchdogCycles = 1000;
  localparam logic [31:0] IdValue = 32'h5454_5031;
  localparam logic [15:0] IdAddress = 16'h0000;
  localparam logic [15:0] BuildAddress = 16'h0004;
  localparam logic [15:0] VersionAddress = 16'h001C;
  localparam logic [31:0] VersionValue = {8'd0, 8'd1, 8'd1, 8'd0};  // 1.1.0

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic in_reset = 1'b1;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  // PORTS
  logic [LINKS-1:0] link_valid;
  logic [LINKS-1:0][31:0] link_data;
  logic [LINKS-1:0] link_parity;
  logic pretrigger;
  logic [23:0] pretrigger_evnum;
  logic l1a;
  logic l1r;
  logic [23:0] l1_evnum;
  logic l2a;
  logic l2r;
  logic [23:0] l2_evnum;
  logic busy;
  logic contrib_valid;
  logic [63:0] contrib_data;
  logic merger_tvalid;
  logic [63:0] merger_tdata;
  logic merger_tlast;
  logic daq_tvalid;
  logic [63:0] daq_tdata;
  logic daq_tlast;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [1:0][LAYERS-1:0] xout_valid;
  logic [1:0][LAYERS-1:0][31:0] xout_data;
  logic [1:0][LAYERS-1:0] xout_half;
  logic [1:0][LAYERS-1:0] xout_parity;

  tt_top u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .link_valid_i      (link_valid),
      .link_data_i       (link_data),
      .link_parity_i     (link_parity),
      .xout_lo_valid_o   (xout_valid[0]),
      .xout_lo_data_o    (xout_data[0]),
      .xout_lo_half_o    (xout_half[0]),
      .xout_lo_parity_o  (xout_parity[0]),
      .xout_hi_valid_o   (xout_valid[1]),
      .xout_hi_data_o    (xout_data[1]),
      .xout_hi_half_o    (xout_half[1]),
      .xout_hi_parity_o  (xout_parity[1]),
      .xin_lo_valid_i    ('0),
      .xin_lo_data_i     ('0),
      .xin_lo_half_i     ('0),
      .xin_lo_parity_i   ('0),
      .xin_hi_valid_i    ('0),
      .xin_hi_data_i     ('0),
      .xin_hi_half_i     ('0),
      .xin_hi_parity_i   ('0),
      .pretrigger_i      (pretrigger),
      .pretrigger_evnum_i(pretrigger_evnum),
      .l1a_i             (l1a),
      .l1r_i             (l1r),
      .l1_evnum_i        (l1_evnum),
      .l2a_i             (l2a),
      .l2r_i             (l2r),
      .l2_evnum_i        (l2_evnum),
      .busy_o            (busy),
      .contrib_valid_o   (contrib_valid),
      .contrib_data_o    (contrib_data),
      .merger_tvalid_o   (merger_tvalid),
      .merger_tready_i   (1'b1),
      .merger_tdata_o    (merger_tdata),
      .merger_tlast_o    (merger_tlast),
      .daq_tvalid_o      (daq_tvalid),
      .daq_tready_i      (1'b1),
      .daq_tdata_o       (daq_tdata),
      .daq_tlast_o       (daq_tlast),
      .psel_i            (psel),
      .penable_i         (penable),
      .pwrite_i          (pwrite),
      .paddr_i           (paddr),
      .pwdata_i          (pwdata),
      .pstrb_i           (pstrb),
      .pprot_i           (pprot),
      .prdata_o          (prdata),
      .pready_o          (pready),
      .pslverr_o         (pslverr)
  );

  always #1.3 clk = ~clk;

  // CONTROL OUTPUTS
  // Inputs change on the falling edge, so the outputs are settled when the rising edge samples them.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    if (in_reset && rst_n == 1'b0 && cycle > 1) begin
      if (busy !== 1'b1 || contrib_valid !== 1'b0 || merger_tvalid !== 1'b0 ||
          daq_tvalid !== 1'b0 || pready !== 1'b0 || xout_valid !== '0) begin
        errors++;
        $error("cycle %0d: reset values busy=%b contrib=%b merger=%b daq=%b pready=%b xout=%b",
               cycle, busy, contrib_valid, merger_tvalid, daq_tvalid, pready, xout_valid);
      end
    end
    if (!in_reset) begin
      if ($isunknown({busy, contrib_valid, merger_tvalid, daq_tvalid, pready, pslverr, xout_valid}))
      begin
        errors++;
        $error(
            "cycle %0d: unknown control output busy=%b contrib=%b merger=%b daq=%b pready=%b pslverr=%b xout=%b",
            cycle, busy, contrib_valid, merger_tvalid, daq_tvalid, pready, pslverr, xout_valid);
      end
      if (merger_tvalid === 1'b1 && merger_tlast === 1'bx
          || daq_tvalid === 1'b1 && daq_tlast === 1'bx) begin
        errors++;
        $error("cycle %0d: unknown TLAST on a valid beat", cycle);
      end
    end
  end

  task automatic apb_read(input logic [15:0] address, output logic [31:0] data);
    @(negedge clk);
    psel   = 1'b1;
    paddr  = address;
    pwrite = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (pready !== 1'b1);
    data = prdata;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // STIMULUS
  initial begin
    logic [31:0] data;

    link_valid = '0;
    link_data = '0;
    link_parity = '0;
    pretrigger = 1'b0;
    pretrigger_evnum = '0;
    l1a = 1'b0;
    l1r = 1'b0;
    l1_evnum = '0;
    l2a = 1'b0;
    l2r = 1'b0;
    l2_evnum = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    // An asynchronous reset acts only on an edge of its input, so reset falls after time 0 and
    // before the first clock edge.
    #0.5 rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    // The synchronizer releases on the second rising edge.
    repeat (3) @(negedge clk);
    in_reset = 1'b0;
    repeat (IdleCycles) @(negedge clk);

    apb_read(IdAddress, data);
    if (data !== IdValue) begin
      errors++;
      $error("ID reads %h, expected %h", data, IdValue);
    end
    apb_read(BuildAddress, data);
    if (data[3:0] !== 4'(LAYERS) || data[15:8] !== 8'(SEGS_PER_LINK - 1) ||
        data[21:16] !== 6'(EVENTS)) begin
      errors++;
      $error("BUILD reads %h", data);
    end
    apb_read(VersionAddress, data);
    if (data !== VersionValue) begin
      errors++;
      $error("VERSION reads %h, expected %h", data, VersionValue);
    end

    repeat (IdleCycles) @(negedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
