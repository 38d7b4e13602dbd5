// Unit testbench of the shared projection at the limits of its 14-bit y and 8-bit deflection.
module tb_projection;
  import tt_pkg::*;

  localparam int unsigned LATENCY = 2;
  localparam int unsigned RANDOM_SEGMENTS = 20_000;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned TAG_W = 11;  // source and index of an import

  typedef logic [TAG_W-1:0] tag_t;

  // DUT
  logic                          clk;
  logic                          rst_n;
  logic                          seg_valid;
  logic signed [   PROJ_Y_W-1:0] seg_y;
  logic signed [PROJ_DEFL_W-1:0] seg_defl;
  tag_t                          seg_tag;
  logic signed [    CONST_W-1:0] yproj_c;
  logic signed [    CONST_W-1:0] alpha_c;
  logic                          proj_valid;
  logic signed [    YPROJ_W-1:0] proj_yproj;
  logic signed [    ALPHA_W-1:0] proj_alpha;
  tag_t                          proj_tag;

  tt_projection #(
      .T(tag_t)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .seg_valid_i (seg_valid),
      .seg_y_i     (seg_y),
      .seg_defl_i  (seg_defl),
      .seg_tag_i   (seg_tag),
      .yproj_c_i   (yproj_c),
      .alpha_c_i   (alpha_c),
      .proj_valid_o(proj_valid),
      .proj_yproj_o(proj_yproj),
      .proj_alpha_o(proj_alpha),
      .proj_tag_o  (proj_tag)
  );

  // SEED
  // The seed comes from a readable name (+seed=NAME), hashed with FNV-1a
  function automatic int unsigned seed_from_name(string name);
    int unsigned hash;
    hash = 32'h811c9dc5;
    foreach (name[position]) hash = (hash ^ int'(name[position])) * 32'h01000193;
    return hash;
  endfunction

  string seed_name;

  initial begin
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "quill";
  end

  // CLOCK AND WATCHDOG
  int unsigned cycle;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // MODEL
  typedef struct {
    int   yproj;
    int   alpha;
    tag_t tag;
    int   due;    // cycle of the output
  } expected_t;

  typedef enum int {
    YPROJ_HIGH,
    YPROJ_LOW,
    ALPHA_HIGH,
    ALPHA_LOW,
    LIMITS
  } limit_e;

  expected_t expected[$];
  int unsigned limit_hits[LIMITS];
  int unsigned checked;

  function automatic int clamp(int value, int bits, limit_e high, limit_e low);
    int maximum;
    maximum = 2 ** (bits - 1) - 1;
    if (value > maximum) begin
      limit_hits[high]++;
      return maximum;
    end
    if (value < -maximum - 1) begin
      limit_hits[low]++;
      return -maximum - 1;
    end
    return value;
  endfunction

  // yproj = sat14(y + ((YPROJ_C * defl + 32) >>> 6))
  // alpha = sat12(defl + ((ALPHA_C * y + 2048) >>> 12))
  function automatic expected_t project(int y, int defl, int c_yproj, int c_alpha, tag_t tag);
    expected_t result;
    result.yproj = clamp(y + ((c_yproj * defl + 32) >>> 6), YPROJ_W, YPROJ_HIGH, YPROJ_LOW);
    result.alpha = clamp(defl + ((c_alpha * y + 2048) >>> 12), ALPHA_W, ALPHA_HIGH, ALPHA_LOW);
    result.tag   = tag;
    result.due   = 0;
    return result;
  endfunction

  // CHECKER
  // Outputs are read just after the edge, where the stimulus also changes
  initial begin
    forever begin
      @(posedge clk);
      #0.1;
      if (rst_n && proj_valid) begin
        if (expected.size() == 0) begin
          $error("unexpected projected segment yproj %0d alpha %0d", proj_yproj, proj_alpha);
          errors++;
        end else begin
          expected_t item;
          item = expected.pop_front();
          checked++;
          if (int'(proj_yproj) != item.yproj || int'(proj_alpha) != item.alpha
              || proj_tag !== item.tag) begin
            $error("yproj %0d alpha %0d tag %h, expected yproj %0d alpha %0d tag %h", proj_yproj,
                   proj_alpha, proj_tag, item.yproj, item.alpha, item.tag);
            errors++;
          end
          if (int'(cycle) != item.due) begin
            $error("output in cycle %0d, expected in cycle %0d", cycle, item.due);
            errors++;
          end
        end
      end
    end
  end

  // STIMULUS
  task automatic idle(int unsigned cycles);
    seg_valid = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.1;
  endtask

  task automatic drive(int y, int defl, int c_yproj, int c_alpha);
    expected_t item;
    seg_valid = 1'b1;
    seg_y     = PROJ_Y_W'(y);
    seg_defl  = PROJ_DEFL_W'(defl);
    seg_tag   = tag_t'($urandom());
    yproj_c   = CONST_W'(c_yproj);
    alpha_c   = CONST_W'(c_alpha);
    item      = project(y, defl, c_yproj, c_alpha, seg_tag);
    item.due  = int'(cycle) + LATENCY;
    expected.push_back(item);
    @(posedge clk);
    #0.1;
    seg_valid = 1'b0;
  endtask

  function automatic int random_signed(int bits);
    return int'($urandom_range(0, 2 ** bits - 1)) - 2 ** (bits - 1);
  endfunction

  // Every combination of the extreme and middle values of the four inputs
  task automatic corners();
    int y_values[] = '{-8192, -8191, -4096, -1, 0, 1, 4095, 8191};
    int defl_values[] = '{-128, -127, -64, -1, 0, 1, 63, 127};
    int const_values[] = '{-2048, -2047, -1, 0, 1, 2047};
    foreach (y_values[y]) begin
      foreach (defl_values[d]) begin
        foreach (const_values[a]) begin
          foreach (const_values[b]) begin
            drive(y_values[y], defl_values[d], const_values[a], const_values[b]);
          end
        end
      end
    end
  endtask

  task automatic random_segments();
    for (int unsigned segment = 0; segment < RANDOM_SEGMENTS; segment++) begin
      drive(random_signed(PROJ_Y_W), random_signed(PROJ_DEFL_W), random_signed(CONST_W),
            random_signed(CONST_W));
      if ($urandom_range(0, 7) == 0) idle($urandom_range(1, 3));
    end
  endtask

  // Local segments (13-bit y, 7-bit deflection) must never reach the yproj limits
  task automatic local_segments();
    int unsigned earlier[LIMITS];
    int y_values[] = '{-4096, -4095, 0, 4095};
    int defl_values[] = '{-64, -63, 0, 63};
    int const_values[] = '{-2048, 0, 2047};
    earlier = limit_hits;
    foreach (y_values[y]) begin
      foreach (defl_values[d]) begin
        foreach (const_values[a]) begin
          drive(y_values[y], defl_values[d], const_values[a], 0);
        end
      end
    end
    if (limit_hits[YPROJ_HIGH] != earlier[YPROJ_HIGH]
        || limit_hits[YPROJ_LOW] != earlier[YPROJ_LOW]) begin
      $error("a local segment reached the yproj limit");
      errors++;
    end
  endtask

  // A reset drops the segments in flight, and the next segment after it is projected as usual
  task automatic reset_in_flight();
    seg_valid = 1'b1;
    seg_y     = '1;
    seg_defl  = '1;
    seg_tag   = '1;
    repeat (LATENCY) @(posedge clk);
    #0.05;
    rst_n = 1'b0;
    seg_valid = 1'b0;
    #0.05;
    if (proj_valid) begin
      $error("projected segment valid in reset");
      errors++;
    end
    idle(2);
    rst_n = 1'b1;
    drive(-8192, -128, -2048, -2048);
    idle(LATENCY + 2);
  endtask

  initial begin
    #0;
    void'($urandom(seed_from_name(seed_name)));
    $display("seed name %s", seed_name);
    errors = 0;
    cycle = 0;
    checked = 0;
    limit_hits = '{default: 0};
    seg_valid = 1'b0;
    seg_y = '0;
    seg_defl = '0;
    seg_tag = '0;
    yproj_c = '0;
    alpha_c = '0;

    rst_n = 1'b0;
    idle(4);
    rst_n = 1'b1;
    idle(2);

    local_segments();
    corners();
    random_segments();
    idle(LATENCY + 2);
    reset_in_flight();

    // TOTALS
    if (expected.size() != 0) begin
      $error("%0d projected segments missing", expected.size());
      errors++;
    end
    for (limit_e limit = limit.first(); limit != LIMITS; limit = limit.next()) begin
      if (limit_hits[limit] == 0) begin
        $error("limit %s never reached", limit.name());
        errors++;
      end
    end
    $display("projection: %0d segments, limits of yproj %0d/%0d, of alpha %0d/%0d (high/low)",
             checked, limit_hits[YPROJ_HIGH], limit_hits[YPROJ_LOW], limit_hits[ALPHA_HIGH],
             limit_hits[ALPHA_LOW]);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
