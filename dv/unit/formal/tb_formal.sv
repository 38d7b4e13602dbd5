// Random stimulus for the formal harnesses, which run their properties as concurrent assertions.
module tb_formal;
  import tt_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG = 40000;
  localparam int unsigned LINKS = 8;
  localparam int unsigned EVENTS = 4;

  logic  clk;
  logic  rst_n = 1'b0;
  string test;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

  // FIFO
  logic       fifo_push_valid = 1'b0;
  logic [3:0] fifo_push_data = '0;
  logic       fifo_pop_ready = 1'b0;
  logic [3:0] fifo_tracked = '0;

  tt_fifo_formal #(
      .DEPTH (3),
      .DATA_W(4)
  ) u_fifo (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .push_valid_i   (fifo_push_valid),
      .push_data_i    (fifo_push_data),
      .pop_ready_i    (fifo_pop_ready),
      .tracked_index_i(fifo_tracked)
  );

  // STREAM SLICE
  logic       slice_valid = 1'b0;
  logic [3:0] slice_data = '0;
  logic       slice_ready = 1'b0;
  logic [3:0] slice_tracked = '0;
  logic       slice_taken_q;

  tt_axis_slice_formal #(
      .DATA_W(4)
  ) u_slice (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_valid_i      (slice_valid),
      .s_data_i       (slice_data),
      .m_ready_i      (slice_ready),
      .tracked_index_i(slice_tracked)
  );

  always_ff @(posedge clk) begin
    slice_taken_q <= slice_valid && u_slice.s_ready;
  end

  // MULTIEVENT BUFFER
  logic                      meb_alloc_valid = 1'b0;
  tt_meb_alloc_t             meb_alloc = '0;
  logic          [LINKS-1:0] meb_close_valid = '0;
  tt_close_t     [LINKS-1:0] meb_close = '0;
  logic                      meb_done_valid = 1'b0;
  tt_trk_done_t              meb_done = '0;
  logic                      meb_cmd_valid = 1'b0;
  tt_meb_cmd_t               meb_cmd = '0;
  logic                      meb_daq_ready = 1'b0;
  logic                      meb_cmd_taken_q;

  tt_meb_formal u_meb (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .alloc_valid_i   (meb_alloc_valid),
      .alloc_i         (meb_alloc),
      .raw_valid_i     ('0),
      .raw_i           ('0),
      .close_valid_i   (meb_close_valid),
      .close_i         (meb_close),
      .trk_wr_valid_i  (1'b0),
      .trk_wr_i        ('0),
      .trk_done_valid_i(meb_done_valid),
      .trk_done_i      (meb_done),
      .cmd_valid_i     (meb_cmd_valid),
      .cmd_i           (meb_cmd),
      .daq_tready_i    (meb_daq_ready)
  );

  always_ff @(posedge clk) begin
    meb_cmd_taken_q <= meb_cmd_valid && u_meb.cmd_ready;
  end

  // CONFIGURATION
  logic               apb_sel = 1'b0;
  logic               apb_enable = 1'b0;
  logic               apb_write = 1'b0;
  logic        [15:0] apb_addr = '0;
  logic        [31:0] apb_wdata = '0;
  logic               cfg_acquire = 1'b0;
  logic               cfg_release = 1'b0;
  logic               cfg_release_bank = 1'b0;
  tt_tbl_rsp_t        cfg_table_rsp = '0;
  logic               apb_done_q;

  tt_cfg_formal u_cfg (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .psel_i             (apb_sel),
      .penable_i          (apb_enable),
      .pwrite_i           (apb_write),
      .paddr_i            (apb_addr),
      .pwdata_i           (apb_wdata),
      .bank_acquire_i     (cfg_acquire),
      .bank_release_i     (cfg_release),
      .bank_release_bank_i(cfg_release_bank),
      .tbl_rsp_i          (cfg_table_rsp),
      .busy_i             (1'b0),
      .slots_free_i       ('0),
      .queue_free_i       ('0),
      .event_count_i      ('0),
      .link_count_i       ('0)
  );

  always_ff @(posedge clk) begin
    apb_done_q <= apb_sel && apb_enable && u_cfg.pready;
  end

  // DRIVERS
  // Inputs change on the falling edge, from the state the rising edge left.
  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic drive_fifo();
    fifo_push_valid = chance(60);
    fifo_push_data  = 4'($urandom);
    fifo_pop_ready  = chance(50);
  endtask

  task automatic drive_slice();
    if (!slice_valid || slice_taken_q) begin
      slice_valid = chance(70);
      slice_data  = 4'($urandom);
    end
    slice_ready = chance(60);
  endtask

  task automatic drive_meb();
    int unsigned slot;

    meb_alloc_valid = u_meb.slot_avail && chance(20);
    meb_alloc       = '0;
    meb_alloc.slot  = u_meb.slot_next;
    meb_alloc.evnum = 24'($urandom);

    for (int link = 0; link < LINKS; link++) begin
      slot = $urandom_range(EVENTS - 1);
      meb_close_valid[link] = u_meb.owned_q[slot] && !u_meb.closed_q[slot][link] && chance(30);
      meb_close[link] = '0;
      meb_close[link].slot_valid = 1'b1;
      meb_close[link].slot = SLOT_W'(slot);
    end

    slot = $urandom_range(EVENTS - 1);
    meb_done_valid = u_meb.owned_q[slot] && !u_meb.done_q[slot] && chance(30);
    meb_done = '0;
    meb_done.slot = SLOT_W'(slot);

    if (!meb_cmd_valid || meb_cmd_taken_q) begin
      slot = $urandom_range(EVENTS - 1);
      meb_cmd_valid = u_meb.owned_q[slot] && !u_meb.commanded_q[slot] && chance(30);
      meb_cmd = '0;
      meb_cmd.op = chance(50) ? MEB_READOUT : MEB_FREE;
      meb_cmd.slot_valid = 1'b1;
      meb_cmd.slot = SLOT_W'(slot);
      meb_cmd.evnum = u_meb.u_meb.desc_q[slot].evnum;
    end
    meb_daq_ready = chance(70);
  endtask

  task automatic drive_cfg();
    int unsigned pick;

    // APB: setup, then access until ready
    if (apb_done_q) begin
      apb_sel    = 1'b0;
      apb_enable = 1'b0;
    end else if (apb_sel) begin
      apb_enable = 1'b1;
    end else if (chance(40)) begin
      pick      = $urandom_range(5);
      apb_sel   = 1'b1;
      apb_write = pick != 5;
      apb_wdata = $urandom;
      apb_addr  = 16'h1000 + 16'(4 * $urandom_range(4));
      if (pick == 0) begin
        apb_addr  = 16'h000C;
        apb_wdata = 32'd1;
      end else if (pick == 1) begin
        apb_addr = 16'h4000 + 16'(4 * $urandom_range(15));
      end else if (pick == 5) begin
        apb_addr = 16'h0008;
      end
    end
    cfg_table_rsp = '0;
    cfg_table_rsp.ready = chance(50);
    cfg_table_rsp.rdata = $urandom;

    // Events take the active bank and give back a bank they hold
    cfg_acquire = chance(10) && int'(u_cfg.users_q[0]) + int'(u_cfg.users_q[1]) < 2 * EVENTS;
    pick = $urandom_range(1);
    cfg_release = u_cfg.users_q[pick] != '0 && chance(10);
    cfg_release_bank = 1'(pick);
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      unique case (test)
        "fifo":  drive_fifo();
        "slice": drive_slice();
        "meb":   drive_meb();
        "cfg":   drive_cfg();
        default: ;
      endcase
    end
  end

  // SEQUENCE
  initial begin
    if (!$value$plusargs("test=%s", test)) begin
      $fatal(1, "no +test given");
    end
    fifo_tracked  = 4'($urandom);
    slice_tracked = 4'($urandom);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
