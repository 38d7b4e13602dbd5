// APB register file with active and shadow configuration banks and the table bus master.
module tt_cfg
  import tt_pkg::*;
#(
    parameter tt_build_t BUILD = TT_BUILD_DEFAULT,
    parameter type tbl_req_t = tt_tbl_req_t,
    parameter type tbl_rsp_t = tt_tbl_rsp_t,
    localparam int unsigned XOUT_INC_W = $clog2(2 * BUILD.layers + 1)  // collector counts per cycle
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // APB4 slave
    input  logic                                            psel_i,
    input  logic                                            penable_i,
    input  logic                                            pwrite_i,
    input  logic            [         15:0]                 paddr_i,
    input  logic            [         31:0]                 pwdata_i,
    input  logic            [          3:0]                 pstrb_i,
    input  logic            [          2:0]                 pprot_i,
    output logic            [         31:0]                 prdata_o,
    output logic                                            pready_o,
    output logic                                            pslverr_o,
    // Configuration banks
    output tt_evcfg_t       [          1:0]                 evcfg_o,
    output logic                                            active_bank_o,
    output logic                                            bank_copy_o,
    input  logic                                            bank_acquire_i,
    input  logic                                            bank_release_i,
    input  logic                                            bank_release_bank_i,
    output tt_ctrl_t                                        ctrl_o,
    // Exchange settings and scheduled commit, compared with the pretrigger port of the block
    output tt_xchg_cfg_t    [          1:0]                 xcfg_o,
    output tt_commit_at_t                                   commit_at_o,
    input  logic                                            pretrigger_i,
    input  logic            [  EVNUM_W-1:0]                 pretrigger_evnum_i,
    output tt_evnum_valid_t                                 commit_late_o,
    // Table bus
    output tbl_req_t                                        tbl_req_o,
    input  tbl_rsp_t                                        tbl_rsp_i,
    // Status and counters
    input  logic                                            busy_i,
    input  logic            [     SLOT_W:0]                 slots_free_i,
    input  logic            [     QIDX_W:0]                 queue_free_i,
    input  tt_event_count_t                                 event_count_i,
    input  tt_link_count_t  [MAX_LINKS-1:0]                 link_count_i,
    input  tt_xin_count_t   [          1:0]                 xin_count_i,
    input  logic            [          1:0][XOUT_INC_W-1:0] xout_sent_i,
    input  logic            [          1:0][XOUT_INC_W-1:0] xout_truncated_i,
    input  logic            [          1:0][XOUT_INC_W-1:0] xout_late_i
);

  localparam int unsigned LINKS = tt_links(BUILD);
  localparam int unsigned LAYERS = BUILD.layers;
  localparam int unsigned EVENT_COUNTERS = 15;
  localparam int unsigned LINK_COUNTERS = 6;
  localparam int unsigned XCHG_COUNTERS = 15;
  localparam int unsigned USERS_W = QIDX_W + 1;
  localparam int unsigned INCREMENT_W = TRACKS_W;
  localparam int unsigned EDGE_SEGS = tt_edge_segs(BUILD);

  localparam logic [31:0] ID_VALUE = 32'h5454_5031;
  localparam logic [31:0] BUILD_VALUE = {
    4'd0, 4'(EDGE_SEGS), 2'd0, 6'(BUILD.events), 8'(BUILD.segs_per_link - 1), 4'd0, 4'(BUILD.layers)
  };
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd1;
  localparam logic [7:0] VERSION_PATCH = 8'd0;
  localparam logic [31:0] VERSION_VALUE = {8'd0, VERSION_MAJOR, VERSION_MINOR, VERSION_PATCH};
  localparam logic [MAX_LINKS-1:0] LINK_MASK = MAX_LINKS'((1 << LINKS) - 1);

  // Direct register addresses
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_BUILD = 16'h0004;
  localparam logic [15:0] ADDR_STATUS = 16'h0008;
  localparam logic [15:0] ADDR_COMMIT = 16'h000C;
  localparam logic [15:0] ADDR_THRESH = 16'h0010;
  localparam logic [15:0] ADDR_FREE = 16'h0014;
  localparam logic [15:0] ADDR_CNT_CLEAR = 16'h0018;
  localparam logic [15:0] ADDR_VERSION = 16'h001C;
  localparam logic [15:0] ADDR_COMMIT_AT = 16'h0020;
  localparam logic [15:0] ADDR_LAST_EVNUM = 16'h0024;

  // Banked register addresses
  localparam logic [15:0] ADDR_CFG_ID = 16'h1000;
  localparam logic [15:0] ADDR_LINK_ENABLE = 16'h1004;
  localparam logic [15:0] ADDR_TIMEOUT = 16'h1008;
  localparam logic [15:0] ADDR_EVENT_LIMIT = 16'h100C;
  localparam logic [15:0] ADDR_BUDGET = 16'h1010;
  localparam logic [15:0] ADDR_XCHG_ENABLE = 16'h1014;
  localparam logic [15:0] ADDR_XCHG_DEADLINE = 16'h1018;

  typedef enum logic [1:0] {
    ACCESS_DIRECT,
    ACCESS_BANKED,
    ACCESS_TABLE,
    ACCESS_ERROR
  } access_e;

  // Address decode, registered with the request
  typedef struct packed {
    access_e    access;
    logic       event_counter;
    logic       xchg_counter;
    logic       link_counter;
    logic [3:0] link;  // link of a link counter
    logic       proj;
    logic       window;
    logic       cond;
    logic       zsel;
    logic       edges;
    logic       xform;
    logic       in_build;
    // Direct registers
    logic       id;
    logic       build;
    logic       version;
    logic       status;
    logic       thresh;
    logic       free;
    logic       commit_at;
    logic       last_evnum;
    // Banked registers of one word
    logic       cfg_id;
    logic       link_enable;
    logic       timeout;
    logic       event_limit;
    logic       budget;
    logic       xchg_enable;
    logic       xchg_deadline;
  } address_decode_t;

  typedef enum logic [2:0] {
    APB_IDLE,
    APB_DECODE,
    APB_HOLD,
    APB_TABLE,
    APB_DONE
  } apb_state_e;

  // RESET VALUE OF A BANK
  function automatic tt_evcfg_t evcfg_reset();
    tt_evcfg_t value;
    value             = '0;
    value.link_enable = LINK_MASK;
    value.timeout     = TIMER_W'(256);
    value.event_limit = TIMER_W'(4096);
    value.budget      = TIME_W'(192);
    return value;
  endfunction

  // Both inputs and outputs disabled and empty bands
  function automatic tt_xchg_cfg_t xcfg_reset();
    tt_xchg_cfg_t value;
    value          = '0;
    value.deadline = TIMER_W'(1024);
    value.edge_lo  = {MAX_LAYERS{14'h3000}};
    value.edge_hi  = {MAX_LAYERS{14'h1000}};
    return value;
  endfunction

  // ADDRESS DECODE
  // Byte lanes below the word are ignored, so an unaligned address selects its word.
  function automatic logic layer_in_range(logic [15:2] addr);
    logic [2:0] layer;
    if (addr[15:9] == 7'h0A) layer = addr[8:6];
    else if (addr[15:7] == 9'h024) layer = addr[5:3];
    else layer = addr[4:2];
    return int'(layer) < LAYERS;
  endfunction

  function automatic address_decode_t decode_address(logic [15:2] addr);
    address_decode_t decode;
    logic [15:0] word;
    logic [3:0] field;
    logic banked_single;

    decode = '0;
    word   = {addr[15:2], 2'b00};
    field  = addr[5:2];

    decode.event_counter = addr[15:6] == 10'h001 && field < 4'(EVENT_COUNTERS);
    decode.xchg_counter = addr[15:7] == 9'h006 && field < 4'(XCHG_COUNTERS);
    decode.link_counter = addr[15:10] == 6'd0 && addr[9:8] != 2'd0 && addr[9:8] != 2'd3
        && addr[4:2] < 3'(LINK_COUNTERS);
    decode.link = 4'(addr[9:5] - 5'd8);
    decode.proj = addr[15:5] == 11'h082;
    decode.window = addr[15:5] == 11'h084;
    decode.cond = addr[15:7] == 9'h022 && addr[3:2] != 2'd3;
    decode.zsel = addr[15:9] == 7'h0A;
    decode.edges = addr[15:5] == 11'h083;
    decode.xform = addr[15:7] == 9'h024;

    decode.in_build = layer_in_range(addr);

    decode.id = word == ADDR_ID;
    decode.build = word == ADDR_BUILD;
    decode.version = word == ADDR_VERSION;
    decode.status = word == ADDR_STATUS;
    decode.thresh = word == ADDR_THRESH;
    decode.free = word == ADDR_FREE;
    decode.commit_at = word == ADDR_COMMIT_AT;
    decode.last_evnum = word == ADDR_LAST_EVNUM;

    decode.cfg_id = word == ADDR_CFG_ID;
    decode.link_enable = word == ADDR_LINK_ENABLE;
    decode.timeout = word == ADDR_TIMEOUT;
    decode.event_limit = word == ADDR_EVENT_LIMIT;
    decode.budget = word == ADDR_BUDGET;
    decode.xchg_enable = word == ADDR_XCHG_ENABLE;
    decode.xchg_deadline = word == ADDR_XCHG_DEADLINE;
    banked_single = decode.cfg_id || decode.link_enable || decode.timeout || decode.event_limit
        || decode.budget || decode.xchg_enable || decode.xchg_deadline;

    if (word inside {ADDR_ID, ADDR_BUILD, ADDR_STATUS, ADDR_COMMIT, ADDR_THRESH, ADDR_FREE,
                     ADDR_CNT_CLEAR, ADDR_VERSION, ADDR_COMMIT_AT, ADDR_LAST_EVNUM}) begin
      decode.access = ACCESS_DIRECT;
    end else if (decode.event_counter || decode.link_counter || decode.xchg_counter) begin
      decode.access = ACCESS_DIRECT;
    end else if (banked_single || decode.proj || decode.window || decode.cond || decode.zsel
                 || decode.edges || decode.xform) begin
      decode.access = ACCESS_BANKED;
    end else if (addr[15:14] != 2'b00) begin
      // The table owner answers gaps in its range with an error
      decode.access = ACCESS_TABLE;
    end else begin
      decode.access = ACCESS_ERROR;
    end
    return decode;
  endfunction

  // APB REQUEST
  // Register the setup phase, so that no APB input reaches the read mux. The address is decoded on
  // its way into the request registers, which keeps the decode out of the read path.
  localparam address_decode_t DecodeReset = decode_address(14'h0000);

  apb_state_e state_q;
  logic [15:0] addr_q;
  address_decode_t decode_q;
  logic write_q;
  logic [31:0] wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q   <= '0;
      decode_q <= DecodeReset;
      write_q  <= 1'b0;
      wdata_q  <= '0;
    end else if (state_q == APB_IDLE && psel_i) begin
      addr_q   <= paddr_i;
      decode_q <= decode_address(paddr_i[15:2]);
      write_q  <= pwrite_i;
      wdata_q  <= pwdata_i;
    end
  end

  // ADDRESS FIELDS
  logic [13:0] word_addr;
  logic [2:0] layer_sel;  // PROJ and WINDOW layer
  logic [2:0] zsel_layer;
  logic [3:0] padrow_sel;
  logic [2:0] cond_sel;
  logic [1:0] cond_field;
  logic [2:0] link_field;
  logic [3:0] event_field;
  logic [2:0] xform_layer;
  logic xchg_side;
  logic layer_in_build;
  logic is_event_counter;
  logic is_proj;
  logic is_window;
  logic is_cond;
  logic is_zsel;
  logic is_edge;
  logic is_xform;
  logic is_xchg_counter;
  logic link_counter_hit;
  logic [3:0] link_counter_sel;
  access_e access_kind;

  assign word_addr = addr_q[15:2];
  assign layer_sel = addr_q[4:2];
  assign zsel_layer = addr_q[8:6];
  assign padrow_sel = addr_q[5:2];
  assign cond_sel = addr_q[6:4];
  assign cond_field = addr_q[3:2];
  assign link_field = addr_q[4:2];
  assign event_field = addr_q[5:2];
  assign xform_layer = addr_q[5:3];
  assign xchg_side = addr_q[6];

  assign is_event_counter = decode_q.event_counter;
  assign is_proj = decode_q.proj;
  assign is_window = decode_q.window;
  assign is_cond = decode_q.cond;
  assign is_zsel = decode_q.zsel;
  assign is_edge = decode_q.edges;
  assign is_xform = decode_q.xform;
  assign is_xchg_counter = decode_q.xchg_counter;
  assign layer_in_build = decode_q.in_build;

  // Writes test the layer on the address itself, so that synthesis sees that no layer above the
  // build is ever written and leaves those bank registers out.
  logic write_in_build;
  assign write_in_build = layer_in_range(addr_q[15:2]);
  assign link_counter_hit = decode_q.link_counter;
  assign link_counter_sel = decode_q.link;
  assign access_kind = decode_q.access;

  // BANK STATE
  logic active_q;
  logic commit_pending_q;
  logic copy_pending_q;
  logic [1:0][USERS_W-1:0] users_q;
  tt_evcfg_t [1:0] evcfg_q;
  tt_xchg_cfg_t [1:0] xcfg_q;
  logic shadow;
  logic shadow_unlocked;
  logic swap;
  logic copy;
  logic write_blocked;

  // Scheduled commit
  logic [EVNUM_W-1:0] commit_at_q;
  logic scheduled_q;  // STATUS[4]
  logic scheduled_any_q;
  logic overdue_q;
  logic late_commit_q;  // STATUS[5]
  logic at_or_after;
  logic commit_due;
  logic scheduled_ready;

  // The compare runs on the port, so that the swap lands in the cycle of the pretrigger and its
  // event already takes the new bank. Dropped pretriggers count as well.
  assign at_or_after = tt_evnum_at_or_after(pretrigger_evnum_i, commit_at_q);
  assign commit_due = pretrigger_i && scheduled_q && (scheduled_any_q || at_or_after);

  // Events acquire the active bank only, so the shadow is free once its last user has left
  assign shadow = !active_q;
  assign shadow_unlocked = users_q[shadow] == '0;
  assign scheduled_ready = commit_due || overdue_q;
  assign swap = (commit_pending_q || scheduled_ready) && !copy_pending_q && shadow_unlocked;
  assign copy = copy_pending_q && shadow_unlocked;
  assign write_blocked = commit_pending_q || copy_pending_q || users_q[shadow] != '0;

  // DIRECT REGISTERS AND COUNTERS
  tt_ctrl_t ctrl_q;
  tt_evnum_valid_t last_evnum_q;
  tt_evnum_valid_t last_evnum;  // with the pretrigger of this cycle
  logic [EVENT_COUNTERS-1:0][31:0] event_counter_q;
  logic [LINKS-1:0][LINK_COUNTERS-1:0][31:0] link_counter_q;
  logic [1:0][XCHG_COUNTERS-1:0][31:0] xchg_counter_q;

  // READ MUX
  tt_evcfg_t shadow_cfg;
  tt_xchg_cfg_t shadow_xcfg;
  logic [31:0] read_data;

  logic [31:0] status_word;
  logic [31:0] thresh_word;
  logic [31:0] free_word;
  logic [31:0] last_evnum_word;

  assign shadow_cfg  = evcfg_q[shadow];
  assign shadow_xcfg = xcfg_q[shadow];

  always_comb begin
    status_word        = '0;
    status_word[0]     = active_q;
    status_word[1]     = users_q[shadow] != '0 || copy_pending_q;
    status_word[2]     = commit_pending_q;
    status_word[3]     = busy_i;
    status_word[4]     = scheduled_q;
    status_word[5]     = late_commit_q;
    status_word[15:8]  = evcfg_q[active_q].cfg_id;
    thresh_word        = '0;
    thresh_word[5:0]   = ctrl_q.slot_thresh;
    thresh_word[14:8]  = ctrl_q.queue_thresh;
    free_word          = '0;
    free_word[5:0]     = 6'(slots_free_i);
    free_word[14:8]    = 7'(queue_free_i);
    last_evnum_word    = '0;
    last_evnum_word[31] = last_evnum_q.valid;
    last_evnum_word[23:0] = last_evnum_q.evnum;
  end

  always_comb begin
    read_data = '0;
    unique case (access_kind)
      ACCESS_DIRECT: begin
        if (is_event_counter) begin
          for (int n = 0; n < EVENT_COUNTERS; n++) begin
            if (event_field == 4'(n)) read_data = event_counter_q[n];
          end
        end else if (is_xchg_counter) begin
          for (int side = 0; side < 2; side++) begin
            for (int n = 0; n < XCHG_COUNTERS; n++) begin
              if (xchg_side == 1'(side) && event_field == 4'(n)) begin
                read_data = xchg_counter_q[side][n];
              end
            end
          end
        end else if (link_counter_hit) begin
          for (int link = 0; link < LINKS; link++) begin
            for (int n = 0; n < LINK_COUNTERS; n++) begin
              if (link_counter_sel == 4'(link) && link_field == 3'(n)) begin
                read_data = link_counter_q[link][n];
              end
            end
          end
        end else begin
          read_data = ID_VALUE & {32{decode_q.id}}
              | BUILD_VALUE & {32{decode_q.build}}
              | VERSION_VALUE & {32{decode_q.version}}
              | status_word & {32{decode_q.status}}
              | thresh_word & {32{decode_q.thresh}}
              | free_word & {32{decode_q.free}}
              | 32'(commit_at_q) & {32{decode_q.commit_at}}
              | last_evnum_word & {32{decode_q.last_evnum}};
        end
      end
      ACCESS_BANKED: begin
        if (is_proj && layer_in_build) begin
          read_data[11:0]  = shadow_cfg.yproj_c[layer_sel];
          read_data[27:16] = shadow_cfg.alpha_c[layer_sel];
        end else if (is_window && layer_in_build) begin
          read_data[11:0]  = shadow_cfg.dy[layer_sel];
          read_data[27:16] = shadow_cfg.da[layer_sel];
        end else if (is_cond) begin
          unique case (cond_field)
            2'd0: begin
              read_data[31]    = shadow_cfg.cond[cond_sel].enable;
              read_data[30]    = shadow_cfg.cond[cond_sel].pair;
              read_data[29:28] = shadow_cfg.cond[cond_sel].charge;
              read_data[15:8]  = shadow_cfg.cond[cond_sel].pid_thr;
              read_data[7:0]   = shadow_cfg.cond[cond_sel].min_count;
            end
            2'd1: read_data[15:0] = shadow_cfg.cond[cond_sel].qpt_limit;
            default: read_data[15:0] = shadow_cfg.cond[cond_sel].prescale;
          endcase
        end else if (is_zsel && layer_in_build) begin
          read_data[11:0] = shadow_cfg.zsel[zsel_layer][padrow_sel];
        end else if (is_edge && layer_in_build) begin
          read_data[13:0]  = shadow_xcfg.edge_lo[layer_sel];
          read_data[29:16] = shadow_xcfg.edge_hi[layer_sel];
        end else if (is_xform && layer_in_build) begin
          if (addr_q[2]) begin
            read_data[15:0]  = shadow_xcfg.xform_b[xchg_side][xform_layer];
            read_data[19:16] = shadow_xcfg.xform_k[xchg_side][xform_layer];
          end else begin
            read_data[13:0]  = shadow_xcfg.xform_a[xchg_side][xform_layer];
            read_data[23:16] = shadow_xcfg.xform_c[xchg_side][xform_layer];
          end
        end else begin
          read_data = 32'(shadow_cfg.cfg_id) & {32{decode_q.cfg_id}}
              | 32'(shadow_cfg.link_enable) & {32{decode_q.link_enable}}
              | 32'(shadow_cfg.timeout) & {32{decode_q.timeout}}
              | 32'(shadow_cfg.event_limit) & {32{decode_q.event_limit}}
              | 32'(shadow_cfg.budget) & {32{decode_q.budget}}
              | 32'(shadow_xcfg.enable) & {32{decode_q.xchg_enable}}
              | 32'(shadow_xcfg.deadline) & {32{decode_q.xchg_deadline}};
        end
      end
      default: read_data = '0;
    endcase
  end

  // BANKED WRITE
  function automatic tt_evcfg_t write_banked(tt_evcfg_t value, logic [13:0] word, logic [31:0] data,
                                             logic in_build);
    tt_evcfg_t result;
    logic [2:0] layer;
    logic [2:0] cond;
    result = value;
    layer  = word[2:0];
    cond   = word[4:2];
    if (word[13:3] == 11'h082) begin
      if (in_build) begin
        result.yproj_c[layer] = data[11:0];
        result.alpha_c[layer] = data[27:16];
      end
    end else if (word[13:3] == 11'h084) begin
      if (in_build) begin
        result.dy[layer] = data[11:0];
        result.da[layer] = data[27:16];
      end
    end else if (word[13:5] == 9'h022) begin
      unique case (word[1:0])
        2'd0: begin
          result.cond[cond].enable    = data[31];
          result.cond[cond].pair      = data[30];
          result.cond[cond].charge    = data[29:28];
          result.cond[cond].pid_thr   = data[15:8];
          result.cond[cond].min_count = data[7:0];
        end
        2'd1: result.cond[cond].qpt_limit = data[15:0];
        2'd2: result.cond[cond].prescale = data[15:0];
        default: ;
      endcase
    end else if (word[13:7] == 7'h0A) begin
      if (in_build) begin
        result.zsel[word[6:4]][word[3:0]] = data[11:0];
      end
    end else begin
      unique case ({
        word, 2'b00
      })
        ADDR_CFG_ID: result.cfg_id = data[7:0];
        ADDR_LINK_ENABLE: result.link_enable = data[15:0] & LINK_MASK;
        ADDR_TIMEOUT: result.timeout = data[15:0];
        ADDR_EVENT_LIMIT: result.event_limit = data[15:0];
        ADDR_BUDGET: result.budget = data[15:0];
        default: ;
      endcase
    end
    return result;
  endfunction

  function automatic tt_xchg_cfg_t write_xchg(tt_xchg_cfg_t value, logic [13:0] word,
                                              logic [29:0] data, logic in_build);
    tt_xchg_cfg_t result;
    logic [2:0] layer;
    logic side;
    result = value;
    layer  = word[2:0];
    side   = word[4];
    if (word[13:3] == 11'h083) begin
      if (in_build) begin
        result.edge_lo[layer] = data[13:0];
        result.edge_hi[layer] = data[29:16];
      end
    end else if (word[13:5] == 9'h024) begin
      if (in_build && word[0]) begin
        result.xform_b[side][word[3:1]] = data[15:0];
        result.xform_k[side][word[3:1]] = data[19:16];
      end else if (in_build) begin
        result.xform_a[side][word[3:1]] = data[13:0];
        result.xform_c[side][word[3:1]] = data[23:16];
      end
    end else begin
      unique case ({
        word, 2'b00
      })
        ADDR_XCHG_ENABLE: result.enable = data[3:0];
        ADDR_XCHG_DEADLINE: result.deadline = data[15:0];
        default: ;
      endcase
    end
    return result;
  endfunction

  // APB STATE MACHINE
  // The first access cycle decodes the registered address. PREADY comes from the state alone.
  access_e access_q;
  logic [31:0] rdata_q;
  logic error_q;
  logic refused_q;
  logic table_valid_q;
  logic held;
  logic refused;
  logic table_issue;
  logic direct_write;
  logic banked_write;

  // A pending scheduled commit refuses banked writes instead of holding them, because the wait for
  // its pretrigger has no bound. No COMMIT_AT write can arrive while a transfer waits in APB_HOLD.
  assign refused = write_q && scheduled_q && access_kind inside {ACCESS_BANKED, ACCESS_TABLE};
  assign held = write_q && write_blocked && !scheduled_q;

  always_comb begin
    table_issue = 1'b0;
    unique case (state_q)
      APB_DECODE: table_issue = access_kind == ACCESS_TABLE && !held;
      APB_HOLD: table_issue = access_q == ACCESS_TABLE && !held;
      default: table_issue = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= APB_IDLE;
      access_q      <= ACCESS_ERROR;
      rdata_q       <= '0;
      error_q       <= 1'b0;
      refused_q     <= 1'b0;
      table_valid_q <= 1'b0;
    end else begin
      unique case (state_q)
        APB_IDLE: begin
          if (psel_i) state_q <= APB_DECODE;
        end
        APB_DECODE: begin
          access_q  <= access_kind;
          rdata_q   <= write_q ? '0 : read_data;
          error_q   <= access_kind == ACCESS_ERROR || refused;
          refused_q <= refused;
          if (table_issue) begin
            state_q       <= APB_TABLE;
            table_valid_q <= 1'b1;
          end else if (held && access_kind inside {ACCESS_BANKED, ACCESS_TABLE}) begin
            state_q <= APB_HOLD;
          end else begin
            state_q <= APB_DONE;
          end
        end
        APB_HOLD: begin
          if (table_issue) begin
            state_q       <= APB_TABLE;
            table_valid_q <= 1'b1;
          end else if (!held) begin
            state_q <= APB_DONE;
          end
        end
        APB_TABLE: begin
          if (tbl_rsp_i.ready) begin
            state_q       <= APB_DONE;
            table_valid_q <= 1'b0;
            rdata_q       <= write_q ? '0 : tbl_rsp_i.rdata;
            error_q       <= tbl_rsp_i.error || refused_q;
          end
        end
        default: state_q <= APB_IDLE;
      endcase
    end
  end

  // Writes take effect in the cycle with PREADY high, so a pretrigger in that cycle keeps the old
  // bank after a commit.
  assign pready_o = state_q == APB_DONE;
  assign prdata_o = rdata_q;
  assign pslverr_o = pready_o && error_q;
  assign direct_write = pready_o && write_q && access_q == ACCESS_DIRECT;
  assign banked_write = pready_o && write_q && access_q == ACCESS_BANKED && !refused_q;

  // TABLE BUS
  // A refused table write goes out as a read, so it keeps the timing of a table access.
  always_comb begin
    tbl_req_o       = '0;
    tbl_req_o.valid = table_valid_q;
    tbl_req_o.write = write_q && !refused_q;
    tbl_req_o.addr  = addr_q;
    tbl_req_o.wdata = wdata_q;
  end

  // COMMIT AND BANKS
  logic commit_write;
  logic commit_at_write;
  logic late_write;
  logic late_locked;
  logic late_count_q;  // counted one cycle late, which keeps the pretrigger port off the counter

  assign commit_write = direct_write && {word_addr, 2'b00} == ADDR_COMMIT && wdata_q[0];
  assign commit_at_write = direct_write && {word_addr, 2'b00} == ADDR_COMMIT_AT;

  // A pretrigger at the port in the access cycle already counts in last_evnum
  assign late_write = commit_at_write && last_evnum.valid && tt_evnum_at_or_after(
      last_evnum.evnum, wdata_q[EVNUM_W-1:0]
  );

  // A write of COMMIT or COMMIT_AT in the cycle of a due pretrigger replaces the scheduled commit
  // before it is found late, but an unlocked swap in that cycle still goes ahead.
  assign late_locked = commit_due && !swap && !overdue_q && !scheduled_any_q && !commit_write
      && !commit_at_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q         <= 1'b0;
      commit_pending_q <= 1'b0;
      copy_pending_q   <= 1'b0;
      commit_at_q      <= '0;
      scheduled_q      <= 1'b0;
      scheduled_any_q  <= 1'b0;
      overdue_q        <= 1'b0;
      late_commit_q    <= 1'b0;
      late_count_q     <= 1'b0;
    end else begin
      if (swap) begin
        active_q         <= !active_q;
        commit_pending_q <= 1'b0;
        copy_pending_q   <= 1'b1;
        scheduled_q      <= 1'b0;
        scheduled_any_q  <= 1'b0;
        overdue_q        <= 1'b0;
      end else if (copy) begin
        copy_pending_q <= 1'b0;
      end
      if (commit_due && !swap) begin
        overdue_q <= 1'b1;
      end
      if (late_locked) begin
        late_commit_q <= 1'b1;
      end
      late_count_q <= late_locked || late_write;

      // Each request cancels a pending request of the other kind
      if (commit_write) begin
        commit_pending_q <= 1'b1;
        scheduled_q      <= 1'b0;
        scheduled_any_q  <= 1'b0;
        overdue_q        <= 1'b0;
        late_commit_q    <= 1'b0;
      end
      if (commit_at_write) begin
        commit_pending_q <= 1'b0;
        commit_at_q      <= wdata_q[EVNUM_W-1:0];
        scheduled_q      <= 1'b1;
        scheduled_any_q  <= late_write;
        overdue_q        <= 1'b0;
        late_commit_q    <= late_write;
      end
    end
  end

  // The sequencer flags every queued event that the late write leaves on the old bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_late_o <= '0;
    end else begin
      commit_late_o.valid <= late_write;
      commit_late_o.evnum <= wdata_q[EVNUM_W-1:0];
    end
  end

  always_comb begin
    commit_at_o         = '0;
    commit_at_o.pending = scheduled_q;
    commit_at_o.any     = scheduled_any_q;
    commit_at_o.overdue = overdue_q;
    commit_at_o.evnum   = commit_at_q;
  end

  // LAST PRETRIGGER
  always_comb begin
    last_evnum.valid = pretrigger_i || last_evnum_q.valid;
    last_evnum.evnum = pretrigger_i ? pretrigger_evnum_i : last_evnum_q.evnum;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_evnum_q <= '0;
    end else begin
      last_evnum_q <= last_evnum;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_users
    logic acquire;
    logic release_bank;

    assign acquire = bank_acquire_i && active_q == 1'(bank);
    assign release_bank = bank_release_i && bank_release_bank_i == 1'(bank);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        users_q[bank] <= '0;
      end else if (acquire && !release_bank) begin
        users_q[bank] <= users_q[bank] + 1'b1;
      end else if (release_bank && !acquire) begin
        users_q[bank] <= users_q[bank] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evcfg_q[0] <= evcfg_reset();
      evcfg_q[1] <= evcfg_reset();
    end else if (copy) begin
      evcfg_q[shadow] <= evcfg_q[active_q];
    end else if (banked_write) begin
      evcfg_q[shadow] <= write_banked(evcfg_q[shadow], word_addr, wdata_q, write_in_build);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xcfg_q[0] <= xcfg_reset();
      xcfg_q[1] <= xcfg_reset();
    end else if (copy) begin
      xcfg_q[shadow] <= xcfg_q[active_q];
    end else if (banked_write) begin
      xcfg_q[shadow] <= write_xchg(xcfg_q[shadow], word_addr, wdata_q[29:0], write_in_build);
    end
  end

  assign evcfg_o = evcfg_q;
  assign xcfg_o = xcfg_q;
  assign active_bank_o = active_q;
  assign bank_copy_o = copy;

  // THRESHOLDS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q.slot_thresh  <= 6'd1;
      ctrl_q.queue_thresh <= 7'd1;
    end else if (direct_write && {word_addr, 2'b00} == ADDR_THRESH) begin
      ctrl_q.slot_thresh  <= wdata_q[5:0];
      ctrl_q.queue_thresh <= wdata_q[14:8];
    end
  end

  assign ctrl_o = ctrl_q;

  // COUNTERS
  logic counter_clear;
  logic [EVENT_COUNTERS-1:0][INCREMENT_W-1:0] event_increment;

  assign counter_clear = direct_write && {word_addr, 2'b00} == ADDR_CNT_CLEAR && wdata_q[0];

  always_comb begin
    event_increment     = '0;
    event_increment[0]  = INCREMENT_W'(event_count_i.pretrigger);
    event_increment[1]  = INCREMENT_W'(event_count_i.not_processed);
    event_increment[2]  = INCREMENT_W'(event_count_i.overflow);
    event_increment[3]  = INCREMENT_W'(event_count_i.lost_l1);
    event_increment[4]  = INCREMENT_W'(event_count_i.lost_l2);
    event_increment[5]  = INCREMENT_W'(event_count_i.stray_l1);
    event_increment[6]  = INCREMENT_W'(event_count_i.stray_l2);
    event_increment[7]  = INCREMENT_W'(event_count_i.late);
    event_increment[8]  = INCREMENT_W'(event_count_i.trigger);
    event_increment[9]  = INCREMENT_W'(event_count_i.merger_drop);
    event_increment[10] = INCREMENT_W'(event_count_i.readout);
    event_increment[11] = INCREMENT_W'(event_count_i.queue_full);
    event_increment[12] = event_count_i.ceded;
    event_increment[13] = INCREMENT_W'(late_count_q);
    event_increment[14] = INCREMENT_W'(event_count_i.xchg_error);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_counter_q <= '0;
    end else if (counter_clear) begin
      event_counter_q <= '0;
    end else begin
      for (int n = 0; n < EVENT_COUNTERS; n++) begin
        event_counter_q[n] <= event_counter_q[n] + 32'(event_increment[n]);
      end
    end
  end

  for (genvar link = 0; link < LINKS; link++) begin : g_link_counters
    logic [LINK_COUNTERS-1:0] increment;

    assign increment = {
      link_count_i[link].timeout,
      link_count_i[link].capacity,
      link_count_i[link].stray,
      link_count_i[link].framing,
      link_count_i[link].parity,
      link_count_i[link].words
    };

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        link_counter_q[link] <= '0;
      end else if (counter_clear) begin
        link_counter_q[link] <= '0;
      end else begin
        for (int n = 0; n < LINK_COUNTERS; n++) begin
          link_counter_q[link][n] <= link_counter_q[link][n] + 32'(increment[n]);
        end
      end
    end
  end

  // Exchange counters 0 to 10 and 14 count the input of a side, 11 to 13 its output
  for (genvar side = 0; side < 2; side++) begin : g_xchg_counters
    logic [XCHG_COUNTERS-1:0][XCNT_INC_W:0] increment;

    always_comb begin
      increment     = '0;
      increment[0]  = (XCNT_INC_W + 1)'(xin_count_i[side].received);
      increment[1]  = (XCNT_INC_W + 1)'(xin_count_i[side].parity);
      increment[2]  = (XCNT_INC_W + 1)'(xin_count_i[side].framing);
      increment[3]  = (XCNT_INC_W + 1)'(xin_count_i[side].count);
      increment[4]  = (XCNT_INC_W + 1)'(xin_count_i[side].capacity);
      increment[5]  = (XCNT_INC_W + 1)'(xin_count_i[side].stale);
      increment[6]  = (XCNT_INC_W + 1)'(xin_count_i[side].newer);
      increment[7]  = (XCNT_INC_W + 1)'(xin_count_i[side].unawaited);
      increment[8]  = (XCNT_INC_W + 1)'(xin_count_i[side].missing);
      increment[9]  = (XCNT_INC_W + 1)'(xin_count_i[side].timeout);
      increment[10] = (XCNT_INC_W + 1)'(xin_count_i[side].saturated);
      increment[11] = (XCNT_INC_W + 1)'(xout_sent_i[side]);
      increment[12] = (XCNT_INC_W + 1)'(xout_truncated_i[side]);
      increment[13] = (XCNT_INC_W + 1)'(xout_late_i[side]);
      increment[14] = (XCNT_INC_W + 1)'(xin_count_i[side].mismatch);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        xchg_counter_q[side] <= '0;
      end else if (counter_clear) begin
        xchg_counter_q[side] <= '0;
      end else begin
        for (int n = 0; n < XCHG_COUNTERS; n++) begin
          xchg_counter_q[side][n] <= xchg_counter_q[side][n] + 32'(increment[n]);
        end
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{penable_i, pstrb_i, pprot_i, link_count_i};

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ))
  else $error("APB transfer changed while waiting");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i)
  else $error("PREADY outside an access phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && state_q != APB_IDLE |->
      addr_q == paddr_i && write_q == pwrite_i && wdata_q == pwdata_i)
  else $error("APB transfer changed after its setup phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decode_q == decode_address(addr_q[15:2]))
  else $error("registered address decode differs from the decode of the address");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tbl_req_o.valid && !tbl_rsp_i.ready |=> tbl_req_o.valid && $stable(
      tbl_req_o
  ))
  else $error("table request changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_release_i |-> users_q[bank_release_bank_i] != '0 ||
      bank_acquire_i && active_q == bank_release_bank_i)
  else $error("bank released with no user");

  assert property (@(posedge clk_i) disable iff (!rst_ni) banked_write |-> !write_blocked)
  else $error("banked write while the shadow is locked");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(swap && copy))
  else $error("swap and copy in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_pending_q && scheduled_q))
  else $error("immediate and scheduled commit pending together");

  assert property (@(posedge clk_i) disable iff (!rst_ni) overdue_q |-> scheduled_q)
  else $error("overdue without a scheduled commit");

  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == APB_HOLD |-> !scheduled_q)
  else $error("write held while a scheduled commit is pending");

endmodule
