// Formal harness of the bank lock of tt_cfg at four layers.
module tt_cfg_formal
  import tt_pkg::*;
#(
    localparam tt_build_t BUILD = '{
        layers: 4,
        channels: 3,
        segs_per_link: 16,
        events: 4,
        min_layers: 4
    }
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            psel_i,
    input logic                            penable_i,
    input logic                            pwrite_i,
    input logic            [         15:0] paddr_i,
    input logic            [         31:0] pwdata_i,
    input logic                            pretrigger_i,
    input logic            [  EVNUM_W-1:0] pretrigger_evnum_i,
    input logic                            bank_acquire_i,
    input logic                            bank_release_i,
    input logic                            bank_release_bank_i,
    input tt_tbl_rsp_t                     tbl_rsp_i,
    input logic                            busy_i,
    input logic            [     SLOT_W:0] slots_free_i,
    input logic            [     QIDX_W:0] queue_free_i,
    input tt_event_count_t                 event_count_i,
    input tt_link_count_t  [MAX_LINKS-1:0] link_count_i
);

  localparam int unsigned USERS_W = QIDX_W + 1;

  logic            [31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  tt_evcfg_t       [ 1:0] evcfg;
  logic                   active_bank;
  logic                   bank_copy;
  tt_ctrl_t               ctrl;
  tt_tbl_req_t            tbl_req;
  tt_xchg_cfg_t    [ 1:0] xcfg;
  tt_commit_at_t          commit_at;
  tt_evnum_valid_t        commit_late;

  logic                   unused_outputs;
  assign unused_outputs = ^{prdata, pslverr, ctrl, tbl_req, commit_late, commit_at};

  // Events always open on the active bank
  tt_cfg #(
      .BUILD(BUILD)
  ) u_cfg (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (4'hf),
      .pprot_i            (3'd0),
      .prdata_o           (prdata),
      .pready_o           (pready),
      .pslverr_o          (pslverr),
      .evcfg_o            (evcfg),
      .active_bank_o      (active_bank),
      .bank_copy_o        (bank_copy),
      .bank_acquire_i     (bank_acquire_i),
      .bank_release_i     (bank_release_i),
      .bank_release_bank_i(bank_release_bank_i),
      .ctrl_o             (ctrl),
      .xcfg_o             (xcfg),
      .commit_at_o        (commit_at),
      .pretrigger_i       (pretrigger_i),
      .pretrigger_evnum_i (pretrigger_evnum_i),
      .commit_late_o      (commit_late),
      .tbl_req_o          (tbl_req),
      .tbl_rsp_i          (tbl_rsp_i),
      .busy_i             (busy_i),
      .slots_free_i       (slots_free_i),
      .queue_free_i       (queue_free_i),
      .event_count_i      (event_count_i),
      .link_count_i       (link_count_i),
      .xin_count_i        ('0),
      .xout_sent_i        ('0),
      .xout_truncated_i   ('0),
      .xout_late_i        ('0)
  );

  // GHOST USER COUNTS
  logic [1:0][USERS_W-1:0] users_q;
  logic [1:0]              acquire;
  logic [1:0]              release_bank;

  for (genvar bank = 0; bank < 2; bank++) begin : g_users
    assign acquire[bank] = bank_acquire_i && active_bank == 1'(bank);
    assign release_bank[bank] = bank_release_i && bank_release_bank_i == 1'(bank);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        users_q[bank] <= '0;
      end else if (acquire[bank] && !release_bank[bank]) begin
        users_q[bank] <= users_q[bank] + 1'b1;
      end else if (release_bank[bank] && !acquire[bank]) begin
        users_q[bank] <= users_q[bank] - 1'b1;
      end
    end
  end

  // ENVIRONMENT
  // A bank is released only by an event that holds it, and no more events are in flight than
  // the event queue holds.
  /* verilator lint_off PROCASSINIT */  // the initial value marks the first cycle of the proof
  logic past_valid_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && bank_release_i) begin
      assume (users_q[bank_release_bank_i] != '0);
    end
    if (rst_ni && bank_acquire_i) begin
      assume (int'(users_q[0]) + int'(users_q[1]) < 2 * int'(BUILD.events));
    end
  end

  // PROPERTIES
  logic               checked_q;  // the cycle before was out of reset
  logic               active_last_q;
  logic         [1:0] held_last_q;
  tt_evcfg_t    [1:0] evcfg_last_q;
  tt_xchg_cfg_t [1:0] xcfg_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q     <= 1'b0;
      active_last_q <= 1'b0;
      held_last_q   <= '0;
      evcfg_last_q  <= '0;
      xcfg_last_q   <= '0;
    end else begin
      checked_q     <= 1'b1;
      active_last_q <= active_bank;
      held_last_q   <= {users_q[1] != '0 || acquire[1], users_q[0] != '0 || acquire[0]};
      evcfg_last_q  <= evcfg;
      xcfg_last_q   <= xcfg;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // The lock counts exactly the events that hold each bank
      assert (u_cfg.users_q == users_q);

      // No copy into a bank that an event holds or takes in this cycle
      if (bank_copy) begin
        assert (users_q[!active_bank] == '0);
      end

      // No software write into a bank that an event holds
      if (u_cfg.banked_write) begin
        assert (users_q[!active_bank] == '0);
      end

      // A swap makes a bank active only when no event held it
      if (checked_q && active_bank != active_last_q) begin
        assert (!held_last_q[active_bank]);
      end

      // The settings of a bank in use never change
      for (int bank = 0; bank < 2; bank++) begin
        if (checked_q && held_last_q[bank]) begin
          assert (evcfg[bank] == evcfg_last_q[bank]);
          assert (xcfg[bank] == xcfg_last_q[bank]);
        end
      end
    end
  end

`ifndef FORMAL
  // SIMULATION ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (u_cfg.users_q == users_q)
  else $error("bank user count differs from the events holding the bank");

  assert property (bank_copy |-> users_q[!active_bank] == '0)
  else $error("copy into a bank in use");

  assert property (u_cfg.banked_write |-> users_q[!active_bank] == '0)
  else $error("software write into a bank in use");

  for (genvar bank = 0; bank < 2; bank++) begin : g_check
    assert property (users_q[bank] != '0 || acquire[bank] |=> $stable(
        evcfg[bank]
    ) && $stable(
        xcfg[bank]
    ))
    else $error("settings of bank %0d changed while in use", bank);
  end
`endif

endmodule
