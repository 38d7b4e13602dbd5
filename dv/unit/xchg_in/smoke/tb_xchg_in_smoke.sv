// Smoke test of one exchange receiver: one awaited event with another outcome on every lane.
module tb_xchg_in_smoke;
  import tt_pkg::*;

  localparam tt_build_t BUILD = TT_BUILD_DEFAULT;
  localparam int LAYERS = BUILD.layers;
  localparam int PORTS = tt_ports(BUILD);
  localparam int EDGE_SEGS = tt_edge_segs(BUILD);
  localparam int D_MAX = 5 + 2 * EDGE_SEGS + 2 * tt_queue_depth(BUILD);
  localparam int DEADLINE = 100;
  localparam int OFFSET = -37;  // negative, to catch a lost sign of A

  logic                                        clk = 1'b0;
  logic                                        rst_n = 1'b0;
  logic              [ LAYERS-1:0]             xin_valid = '0;
  logic              [ LAYERS-1:0][      31:0] xin_data = '0;
  logic              [ LAYERS-1:0]             xin_half = '0;
  logic              [ LAYERS-1:0]             xin_parity = '0;
  logic                                        ev_open = 1'b0;
  tt_tag_t                                     ev_tag = '0;
  logic              [EVNUM_W-1:0]             ev_evnum = '0;
  tt_evcfg_t         [        1:0]             evcfg = '0;
  tt_xchg_cfg_t      [        1:0]             xcfg = '0;
  logic              [ LAYERS-1:0]             imp_valid;
  tt_import_t        [ LAYERS-1:0]             imp;
  logic                                        close_valid;
  tt_xin_close_t                               close;
  tt_import_rd_t     [  PORTS-1:0][LAYERS-1:0] rd = '0;
  tt_stored_import_t [  PORTS-1:0][LAYERS-1:0] rd_data;
  tt_xin_count_t                               count;

  tt_xchg_in #(
      .BUILD(BUILD),
      .SIDE (0)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .xin_valid_i      (xin_valid),
      .xin_data_i       (xin_data),
      .xin_half_i       (xin_half),
      .xin_parity_i     (xin_parity),
      .ev_open_i        (ev_open),
      .ev_tag_i         (ev_tag),
      .ev_evnum_i       (ev_evnum),
      .evcfg_i          (evcfg),
      .xcfg_i           (xcfg),
      .imp_valid_o      (imp_valid),
      .imp_o            (imp),
      .xin_close_valid_o(close_valid),
      .xin_close_o      (close),
      .imp_rd_i         (rd),
      .imp_rd_data_o    (rd_data),
      .count_o          (count)
  );

  always #5 clk = !clk;

  int cycle = 0;
  int errors = 0;
  int imports = 0;
  int closes = 0;
  int close_cycle = 0;
  tt_xin_close_t seen;
  int received = 0;
  int framing = 0;
  int saturated = 0;
  int mismatch = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    // Flops hold random values until the first edge in reset, so the tallies start after it.
    if (rst_n) begin
      for (int lane = 0; lane < LAYERS; lane++) begin
        if (imp_valid[lane]) begin
          imports++;
          if (imports > 5) begin
            if (imp[lane].yproj != -14'sd8192 || imp[lane].alpha != 12'sd127) errors++;
          end else if (imp[lane].yproj != expected_y(
                  lane, int'(imp[lane].index)
              ) || imp[lane].alpha != 12'sd4 || imp[lane].source != SOURCE_LOWER) begin
            errors++;
            $display("ERROR: import lane %0d index %0d yproj %0d", lane, imp[lane].index,
                     imp[lane].yproj);
          end
        end
      end
      if (close_valid) begin
        closes++;
        close_cycle = cycle;
        seen = close;
      end
      received += int'(count.received);
      saturated += int'(count.saturated);
      mismatch += int'(count.mismatch);
      framing += int'(count.framing);
    end
  end

  function automatic logic signed [YPROJ_W-1:0] expected_y(int lane, int index);
    if (lane == 0) return YPROJ_W'(100 * (index + 1) + OFFSET);
    return YPROJ_W'((lane == 4 ? 7 : 9) + OFFSET);
  endfunction

  function automatic logic [31:0] header_word(int evnum);
    return {1'b0, 6'd0, 12'(evnum >> 12), 1'b1, 12'(evnum)};
  endfunction

  function automatic logic [31:0] marker_word(int beats, int cfg_id = 0);
    return {1'b1, 4'd0, 6'd0, 8'(cfg_id), 1'b1, 4'd0, 8'(beats)};
  endfunction

  function automatic logic [31:0] data_word(int y);
    return {8'd7, 4'd2, 7'd3, 1'b0, 12'(y)};
  endfunction

  task automatic send(int lane, logic [31:0] word, bit bad = 0);
    xin_valid[lane]  = 1'b1;
    xin_data[lane]   = word;
    xin_half[lane]   = 1'b0;
    xin_parity[lane] = !(^word) ^ bad;
  endtask

  int pretrigger;

  initial begin
    for (int bank = 0; bank < 2; bank++) begin
      xcfg[bank].enable   = 4'b0011;
      xcfg[bank].deadline = 16'(DEADLINE);
      for (int layer = 0; layer < MAX_LAYERS; layer++) begin
        xcfg[bank].xform_a[0][layer] = 14'(OFFSET);
        xcfg[bank].xform_b[0][layer] = 16'sd256;
        xcfg[bank].xform_k[0][layer] = 4'd8;
        xcfg[bank].xform_c[0][layer] = 8'sd1;
      end
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // pretrigger cycle: headers at the port
    pretrigger = cycle;
    send(0, header_word(5));
    send(1, header_word(4));
    send(2, header_word(6));
    send(3, data_word(1), 1);
    send(4, header_word(5));
    send(5, header_word(5));
    @(negedge clk);
    xin_valid = '0;
    ev_open = 1'b1;
    ev_tag.processed = 1'b1;
    ev_tag.be_bank = 1'b1;
    ev_tag.qidx = 6'd3;
    ev_evnum = 24'd5;
    send(0, data_word(100));
    send(1, marker_word(0));
    send(4, data_word(7));
    @(negedge clk);
    ev_open   = 1'b0;
    xin_valid = '0;
    send(0, data_word(200));
    send(1, header_word(5));
    send(4, marker_word(2));
    send(5, data_word(9));
    @(negedge clk);
    xin_valid = '0;
    send(0, data_word(300));
    send(1, marker_word(0, 1));
    @(negedge clk);
    xin_valid = '0;
    send(0, marker_word(3));
    @(negedge clk);
    xin_valid = '0;

    // Lane 5 closes by its marker in the timeout cycle, which takes the beat before the timeout.
    while (cycle < pretrigger + DEADLINE + D_MAX) @(negedge clk);
    send(5, marker_word(1));
    @(negedge clk);
    xin_valid = '0;
    repeat (12) @(negedge clk);
    rd[0][0] = '{valid: 1'b1, be_bank: 1'b1, index: 4'd1};
    @(negedge clk);
    @(negedge clk);

    if (imports != 5) begin
      errors++;
      $display("ERROR: %0d imports, expected 5", imports);
    end
    if (closes != 1 || seen.qidx != 6'd3 || seen.status != 5'b01011) begin
      errors++;
      $display("ERROR: %0d closes, status %b", closes, seen.status);
    end
    if (close_cycle != pretrigger + DEADLINE + D_MAX + 8) begin
      errors++;
      $display("ERROR: close in cycle %0d, expected %0d", close_cycle,
               pretrigger + DEADLINE + D_MAX + 8);
    end
    if (rd_data[0][0].y != 14'(200 + OFFSET) || rd_data[0][0].pid != 8'd7) begin
      errors++;
      $display("ERROR: store read y %0d pid %0d", rd_data[0][0].y, rd_data[0][0].pid);
    end
    if (received != 17 || framing != 1 || mismatch != 1) begin
      errors++;
      $display("ERROR: received %0d framing %0d", received, framing);
    end
    // Second event on bank 1: y' = 5 - 4 * y saturates low, defl' = 3 + 127 saturates high.
    ev_tag.cfg_bank = 1'b1;
    ev_tag.be_bank = 1'b0;
    ev_tag.qidx = 6'd4;
    xcfg[1].xform_a[0][0] = 14'sd5;
    xcfg[1].xform_b[0][0] = -16'sd4;
    xcfg[1].xform_k[0][0] = 4'd0;
    xcfg[1].xform_c[0][0] = 8'sd127;
    @(negedge clk);
    ev_open  = 1'b1;
    ev_evnum = 24'hfffffe;
    send(0, header_word(int'(24'hfffffe)));
    @(negedge clk);
    ev_open   = 1'b0;
    xin_valid = '0;
    send(0, data_word(4000));
    @(negedge clk);
    xin_valid = '0;
    send(0, marker_word(1));
    @(negedge clk);
    xin_valid = '0;
    repeat (8) @(negedge clk);
    rd[0][0] = '{valid: 1'b1, be_bank: 1'b0, index: 4'd0};
    @(negedge clk);
    @(negedge clk);
    if (rd_data[0][0].y != -14'sd8192) begin
      errors++;
      $display("ERROR: saturated y %0d", rd_data[0][0].y);
    end
    if (saturated != 1) begin
      errors++;
      $display("ERROR: %0d saturations", saturated);
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
