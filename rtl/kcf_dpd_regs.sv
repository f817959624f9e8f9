// =============================================================================
// kcf_dpd_regs.sv
// DPD APB4 registers, table and capture windows
// =============================================================================

module kcf_dpd_regs #(
    parameter kcf_dpd_pkg::kcf_dpd_cfg_t CFG      = kcf_dpd_pkg::KCF_DPD_CFG,
    parameter type                       req_t    = kcf_dpd_pkg::kcf_dpd_lut_req_t,
    parameter type                       rsp_t    = kcf_dpd_pkg::kcf_dpd_lut_rsp_t,
    parameter type                       rd_req_t = kcf_dpd_pkg::kcf_dpd_cap_rd_req_t,
    parameter type                       rd_rsp_t = kcf_dpd_pkg::kcf_dpd_cap_rd_rsp_t
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               psel,
    input  logic                                               penable,
    input  logic                                               pwrite,
    input  logic                               [         15:0] paddr,
    input  logic                               [         31:0] pwdata,
    input  logic                               [          3:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */  // protection is ignored by the map
    input  logic                               [          2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                               pready,
    output logic                               [         31:0] prdata,
    output logic                                               pslverr,
    output logic                                               bypass,
    output req_t                                               lut_req,
    input  rsp_t                                               lut_rsp,
    input  kcf_dpd_pkg::kcf_dpd_lut_status_t                   lut_status,
    input  logic                                               swap_done,
    input  logic                               [CFG.lanes-1:0] saturated,
    input  logic                                               sat_valid,
    output kcf_dpd_pkg::kcf_dpd_cap_cfg_t                      cap_cfg,
    output kcf_dpd_pkg::kcf_dpd_cap_cmd_t                      cap_cmd,
    input  kcf_dpd_pkg::kcf_dpd_cap_status_t                   cap_status,
    output kcf_dpd_pkg::kcf_dpd_align_cfg_t                    align_cfg,
    output logic                                               align_start,
    input  kcf_dpd_pkg::kcf_dpd_align_status_t                 align_status,
    input  kcf_dpd_pkg::kcf_dpd_write_back_t                   write_back,
    output rd_req_t                                            cap_rd_req,
    input  rd_rsp_t                                            cap_rd_rsp,
    output logic                                               irq
);

  import kcf_dpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned BRANCHES = CFG.branches;
  localparam int unsigned LANE_SEL_W = $clog2(LANES);
  localparam int unsigned IRQ_W = 3;
  localparam logic signed [LAG_W+1:0] LAST_LAG_MAX = (LAG_W + 2)'(2 ** (LAG_W - 1) - 1);
  localparam int unsigned LAG_COUNT_MIN = 3;

  if (BRANCHES > 16 || LANES > 2) begin : g_map_check
    $error("build does not fit the register map");
  end

  // Fixed values
  localparam logic [PDATA_W-1:0] ID_VALUE = 32'h4B44_5002;
  localparam logic [PDATA_W-1:0] BUILD_VALUE = {16'd0, 4'(MAX_DELAY), 8'(BRANCHES), 4'(LANES)};
  localparam logic [PDATA_W-1:0] LATENCY_VALUE = PDATA_W'(DPD_LAT);

  // Reset values
  localparam logic [AMP_W-1:0] LEVEL_RESET = 16'hFFFF;
  localparam logic signed [GAIN_W-1:0] GAIN_ONE = 18'sh1_0000;
  localparam logic [LAG_COUNT_W-1:0] LAG_COUNT_RESET = 10'd64;
  localparam logic [METRIC_W-1:0] FLOOR_RESET = 16'h1000;

  // Register addresses
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_BUILD = 16'h0004;
  localparam logic [15:0] ADDR_LATENCY = 16'h0008;
  localparam logic [15:0] ADDR_CTRL = 16'h0010;
  localparam logic [15:0] ADDR_CMD = 16'h0014;
  localparam logic [15:0] ADDR_STATUS = 16'h0018;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0020;
  localparam logic [15:0] ADDR_IRQ_MASK = 16'h0024;
  localparam logic [15:0] ADDR_IRQ_CLEAR = 16'h0028;
  localparam logic [15:0] ADDR_STAT_SATURATED = 16'h0030;
  localparam logic [15:0] ADDR_STAT_CAPTURES = 16'h0034;
  localparam logic [15:0] ADDR_STAT_ABORTS = 16'h0038;
  localparam logic [15:0] ADDR_STAT_SWAPS = 16'h003C;
  localparam logic [15:0] ADDR_CAP_CTRL = 16'h0100;
  localparam logic [15:0] ADDR_CAP_LEVEL = 16'h0104;
  localparam logic [15:0] ADDR_CAP_DELAY = 16'h0108;
  localparam logic [15:0] ADDR_CAP_GAIN_I = 16'h010C;
  localparam logic [15:0] ADDR_CAP_GAIN_Q = 16'h0110;
  localparam logic [15:0] ADDR_ALIGN_CTRL = 16'h0140;
  localparam logic [15:0] ADDR_ALIGN_RANGE = 16'h0144;
  localparam logic [15:0] ADDR_ALIGN_FLOOR = 16'h0148;
  localparam logic [15:0] ADDR_ALIGN_LAG = 16'h0150;
  localparam logic [15:0] ADDR_ALIGN_GAIN_I = 16'h0154;
  localparam logic [15:0] ADDR_ALIGN_GAIN_Q = 16'h0158;
  localparam logic [15:0] ADDR_ALIGN_METRIC = 16'h015C;

  // Windows: BRANCH[b] in 0x0040 to 0x007C, tables in 0x4000 to 0x7FFC,
  // CAP_TX in 0x8000 to 0xBFFC and CAP_OBS in 0xC000 to 0xFFFC
  localparam logic [9:0] ROW_BRANCH = 10'h001;
  localparam logic [1:0] WINDOW_TABLE = 2'b01;
  localparam logic [1:0] WINDOW_CAP_TX = 2'b10;
  localparam logic [1:0] WINDOW_CAP_OBS = 2'b11;

  // Fields
  localparam int unsigned CTRL_BYPASS = 0;
  localparam int unsigned CTRL_TX_TAP = 1;
  localparam int unsigned CMD_SWAP = 0;
  localparam int unsigned CMD_ARM = 1;
  localparam int unsigned CMD_TRIGGER = 2;
  localparam int unsigned CMD_ALIGN = 3;
  localparam int unsigned CMD_STATS_CLEAR = 4;
  localparam int unsigned CMD_DISARM = 5;
  localparam int unsigned CMD_W = 6;
  localparam int unsigned DELAY_FRAC_LSB = 16;
  localparam int unsigned RANGE_COUNT_LSB = 16;
  localparam int unsigned LAG_FRAC_LSB = 16;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_BUILD,
    REG_LATENCY,
    REG_CTRL,
    REG_CMD,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_MASK,
    REG_IRQ_CLEAR,
    REG_STAT_SATURATED,
    REG_STAT_CAPTURES,
    REG_STAT_ABORTS,
    REG_STAT_SWAPS,
    REG_BRANCH,
    REG_CAP_CTRL,
    REG_CAP_LEVEL,
    REG_CAP_DELAY,
    REG_CAP_GAIN_I,
    REG_CAP_GAIN_Q,
    REG_ALIGN_CTRL,
    REG_ALIGN_RANGE,
    REG_ALIGN_FLOOR,
    REG_ALIGN_LAG,
    REG_ALIGN_GAIN_I,
    REG_ALIGN_GAIN_Q,
    REG_ALIGN_METRIC,
    REG_TABLE,
    REG_CAP_TX,
    REG_CAP_OBS
  } reg_e;

  typedef enum logic [1:0] {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO
  } access_e;

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_ACCESS,
    APB_TABLE,
    APB_CAPTURE
  } apb_state_e;

  function automatic access_e access_of(reg_e sel);
    unique case (sel)
      REG_CTRL, REG_IRQ_MASK, REG_BRANCH, REG_TABLE, REG_CAP_CTRL, REG_CAP_LEVEL, REG_CAP_DELAY,
      REG_CAP_GAIN_I, REG_CAP_GAIN_Q, REG_ALIGN_CTRL, REG_ALIGN_RANGE, REG_ALIGN_FLOOR:
      return ACCESS_RW;
      REG_CMD, REG_IRQ_CLEAR: return ACCESS_WO;
      default: return ACCESS_RO;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Address decode, setup cycle
  // ---------------------------------------------------------------------------

  reg_e                           map_sel;
  logic        [BRANCH_IDX_W-1:0] map_branch;
  logic        [ ENTRY_IDX_W-1:0] map_entry;
  logic                           branch_hit;
  logic                           entry_hit;
  logic        [  CAP_ADDR_W-1:0] map_sample;
  logic        [       CMD_W-1:0] cmd_bits;
  logic signed [       LAG_W+1:0] range_first;
  logic signed [       LAG_W+1:0] range_last;
  logic        [ LAG_COUNT_W-1:0] range_count;
  logic                           range_invalid;
  logic                           cmd_invalid;
  logic                           map_error;

  assign map_branch = (paddr[15:14] == WINDOW_TABLE) ? paddr[13:10] : paddr[5:2];
  assign map_entry  = paddr[9:3];
  assign map_sample = paddr[13:2];
  assign branch_hit = 32'(map_branch) < BRANCHES;
  assign entry_hit  = 32'(map_entry) < ENTRIES;

  always_comb begin
    map_sel = REG_NONE;
    if (paddr[1:0] == 2'b00) begin
      unique case (paddr[15:14])
        WINDOW_TABLE:   if (branch_hit && entry_hit) map_sel = REG_TABLE;
        WINDOW_CAP_TX:  map_sel = REG_CAP_TX;
        WINDOW_CAP_OBS: map_sel = REG_CAP_OBS;
        default: begin
          if (paddr[15:6] == ROW_BRANCH) begin
            if (branch_hit) map_sel = REG_BRANCH;
          end else begin
            unique case (paddr)
              ADDR_ID: map_sel = REG_ID;
              ADDR_BUILD: map_sel = REG_BUILD;
              ADDR_LATENCY: map_sel = REG_LATENCY;
              ADDR_CTRL: map_sel = REG_CTRL;
              ADDR_CMD: map_sel = REG_CMD;
              ADDR_STATUS: map_sel = REG_STATUS;
              ADDR_IRQ_STATUS: map_sel = REG_IRQ_STATUS;
              ADDR_IRQ_MASK: map_sel = REG_IRQ_MASK;
              ADDR_IRQ_CLEAR: map_sel = REG_IRQ_CLEAR;
              ADDR_STAT_SATURATED: map_sel = REG_STAT_SATURATED;
              ADDR_STAT_CAPTURES: map_sel = REG_STAT_CAPTURES;
              ADDR_STAT_ABORTS: map_sel = REG_STAT_ABORTS;
              ADDR_STAT_SWAPS: map_sel = REG_STAT_SWAPS;
              ADDR_CAP_CTRL: map_sel = REG_CAP_CTRL;
              ADDR_CAP_LEVEL: map_sel = REG_CAP_LEVEL;
              ADDR_CAP_DELAY: map_sel = REG_CAP_DELAY;
              ADDR_CAP_GAIN_I: map_sel = REG_CAP_GAIN_I;
              ADDR_CAP_GAIN_Q: map_sel = REG_CAP_GAIN_Q;
              ADDR_ALIGN_CTRL: map_sel = REG_ALIGN_CTRL;
              ADDR_ALIGN_RANGE: map_sel = REG_ALIGN_RANGE;
              ADDR_ALIGN_FLOOR: map_sel = REG_ALIGN_FLOOR;
              ADDR_ALIGN_LAG: map_sel = REG_ALIGN_LAG;
              ADDR_ALIGN_GAIN_I: map_sel = REG_ALIGN_GAIN_I;
              ADDR_ALIGN_GAIN_Q: map_sel = REG_ALIGN_GAIN_Q;
              ADDR_ALIGN_METRIC: map_sel = REG_ALIGN_METRIC;
              default: map_sel = REG_NONE;
            endcase
          end
        end
      endcase
    end
  end

  // Value checks see only the defined bits of a field
  assign cmd_bits = pwdata[CMD_W-1:0];
  assign range_count = pwdata[RANGE_COUNT_LSB+:LAG_COUNT_W];
  assign range_first = $signed({{2{pwdata[LAG_W-1]}}, pwdata[LAG_W-1:0]});
  assign range_last = range_first + $signed({2'b00, range_count}) - (LAG_W + 2)'(1);
  assign range_invalid = map_sel == REG_ALIGN_RANGE &&
                         (32'(range_count) < LAG_COUNT_MIN || 32'(range_count) > LAGS_MAX ||
                          range_last > LAST_LAG_MAX);
  assign cmd_invalid = map_sel == REG_CMD && (cmd_bits & (cmd_bits - CMD_W'(1))) != '0;

  assign map_error = map_sel == REG_NONE || (pwrite && (pstrb != 4'hF || access_of(
      map_sel
  ) == ACCESS_RO || range_invalid || cmd_invalid));

  // ---------------------------------------------------------------------------
  // Transfer capture
  // ---------------------------------------------------------------------------

  // Decode, write data and the static checks are taken in the setup cycle,
  // so that the access cycle works from flops and the state of that cycle.
  apb_state_e                       apb_state;
  reg_e                             sel_q;
  logic                             write_q;
  logic            [   PDATA_W-1:0] wdata_q;
  logic                             error_q;
  logic            [CAP_ADDR_W-1:0] sample_q;
  kcf_dpd_lut_op_e                  lut_op_q;
  kcf_dpd_lut_op_e                  map_op;
  logic                             map_table;
  logic                             capture;
  logic                             table_issue;

  assign capture = apb_state == APB_IDLE && psel;
  assign map_table = !map_error && (map_sel == REG_TABLE || map_sel == REG_BRANCH ||
                                    (map_sel == REG_CMD && pwrite && cmd_bits[CMD_SWAP]));
  assign table_issue = capture && map_table;

  always_comb begin
    unique case (map_sel)
      REG_TABLE: map_op = pwrite ? LUT_TABLE_WRITE : LUT_TABLE_READ;
      REG_BRANCH: map_op = pwrite ? LUT_SETTING_WRITE : LUT_SETTING_READ;
      default: map_op = LUT_SWAP;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q    <= REG_NONE;
      write_q  <= 1'b0;
      wdata_q  <= '0;
      error_q  <= 1'b0;
      sample_q <= '0;
      lut_op_q <= LUT_TABLE_READ;
    end else if (capture) begin
      sel_q    <= map_sel;
      write_q  <= pwrite;
      wdata_q  <= pwdata;
      error_q  <= map_error;
      sample_q <= map_sample;
      lut_op_q <= map_op;
    end
  end

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------

  logic                                tx_tap_q;
  logic                                swap_refused_q;
  logic                                align_running_q;
  logic                                align_valid_q;
  kcf_dpd_align_result_t               result_q;
  logic                  [COUNT_W-1:0] saturated_count;
  logic                  [COUNT_W-1:0] capture_count;
  logic                  [COUNT_W-1:0] abort_count;
  logic                  [COUNT_W-1:0] swap_count;

  // ---------------------------------------------------------------------------
  // Access cycle
  // ---------------------------------------------------------------------------

  logic                                access_cycle;
  logic                                align_busy;
  logic                                capture_busy;
  logic                                capture_setting;
  logic                                align_setting;
  logic                                refused;
  logic                                access_error;
  logic                                write_done;
  logic                                capture_read;
  logic                                table_access;
  logic                                cmd_done;

  assign access_cycle = apb_state == APB_ACCESS;

  // The flag covers the cycle between the command and the busy output of the
  // alignment, so a settings write can never land in that gap.
  assign align_busy = align_status.busy || align_running_q;
  assign capture_busy = cap_status.armed || cap_status.capturing || align_busy;

  assign capture_setting = sel_q inside {REG_CAP_CTRL, REG_CAP_LEVEL, REG_CAP_DELAY,
                                         REG_CAP_GAIN_I, REG_CAP_GAIN_Q};
  assign align_setting = sel_q inside {REG_ALIGN_CTRL, REG_ALIGN_RANGE, REG_ALIGN_FLOOR};

  // Refusals that depend on the state in the access cycle
  always_comb begin
    refused = 1'b0;
    if (write_q) begin
      unique case (1'b1)
        capture_setting: refused = capture_busy;
        align_setting: refused = align_busy;
        sel_q == REG_CTRL: refused = capture_busy && wdata_q[CTRL_TX_TAP] != tx_tap_q;
        sel_q == REG_CMD: begin
          refused = (wdata_q[CMD_ARM] && align_busy) ||
                    (wdata_q[CMD_ALIGN] && (!cap_status.valid || cap_status.armed ||
                                            cap_status.capturing || align_busy));
        end
        default: refused = 1'b0;
      endcase
    end else if (sel_q == REG_CAP_TX || sel_q == REG_CAP_OBS) begin
      refused = capture_busy;
    end
  end

  assign access_error = error_q || refused;
  assign write_done = access_cycle && write_q && !access_error && !table_access;
  assign capture_read = access_cycle && !write_q && !access_error &&
                        (sel_q == REG_CAP_TX || sel_q == REG_CAP_OBS);
  assign cmd_done = write_done && sel_q == REG_CMD;

  // ---------------------------------------------------------------------------
  // Transfer state
  // ---------------------------------------------------------------------------

  logic [RD_LAT-1:0] capture_wait_q;
  logic              lut_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state <= APB_IDLE;
    end else begin
      unique case (apb_state)
        APB_IDLE: if (psel) apb_state <= APB_ACCESS;
        APB_ACCESS: begin
          if (table_access) begin
            apb_state <= APB_TABLE;
          end else if (capture_read) begin
            apb_state <= APB_CAPTURE;
          end else begin
            apb_state <= APB_IDLE;
          end
        end
        APB_TABLE: apb_state <= APB_IDLE;
        APB_CAPTURE: if (capture_wait_q[RD_LAT-1]) apb_state <= APB_IDLE;
        default: apb_state <= APB_IDLE;
      endcase
    end
  end

  // Capture read data arrives RD_LAT cycles after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_wait_q <= '0;
    end else begin
      capture_wait_q <= {capture_wait_q[RD_LAT-2:0], capture_read};
    end
  end

  // Pending state as the table unit saw it when it decided on the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lut_pending_q <= 1'b0;
    end else if (table_access) begin
      lut_pending_q <= lut_status.pending;
    end
  end

  // ---------------------------------------------------------------------------
  // Table unit requests
  // ---------------------------------------------------------------------------

  // A table request is the access cycle of a table transfer, and only its
  // valid is reset. The fields decode the table entry that is written, so a
  // reset near a clock edge that cleared them could write another entry.
  logic                               request_valid_q;
  kcf_dpd_lut_op_e                    request_op_q;
  logic            [BRANCH_IDX_W-1:0] request_branch_q;
  logic            [ ENTRY_IDX_W-1:0] request_entry_q;
  logic                               request_comp_q;
  logic            [     PDATA_W-1:0] request_wdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else begin
      request_valid_q <= table_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (table_issue) begin
      request_op_q     <= map_op;
      request_branch_q <= map_branch;
      request_entry_q  <= map_entry;
      request_comp_q   <= paddr[2];
      request_wdata_q  <= pwdata;
    end
  end

  assign table_access = request_valid_q;

  always_comb begin
    lut_req        = '0;
    lut_req.valid  = request_valid_q;
    lut_req.op     = request_op_q;
    lut_req.branch = request_branch_q;
    lut_req.entry  = request_entry_q;
    lut_req.comp   = request_comp_q;
    lut_req.wdata  = request_wdata_q;
  end

  logic table_done;
  logic swap_answer;
  logic swap_refused;
  logic swap_accepted;

  assign table_done    = apb_state == APB_TABLE;
  assign swap_answer   = table_done && lut_op_q == LUT_SWAP;
  assign swap_refused  = swap_answer && lut_rsp.refused && !lut_pending_q;
  assign swap_accepted = swap_answer && !lut_rsp.refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_refused_q <= 1'b0;
    end else if (swap_refused) begin
      swap_refused_q <= 1'b1;
    end else if (swap_accepted) begin
      swap_refused_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Capture window requests
  // ---------------------------------------------------------------------------

  logic [PDATA_W-1:0] capture_word;
  logic               obs_q;
  logic [  LANES-1:0] lane_q;

  logic [  LANES-1:0] lane_select;

  always_comb begin
    cap_rd_req       = '0;
    cap_rd_req.valid = capture_read;
    cap_rd_req.addr  = CAP_BEAT_ADDR_W'(sample_q >> LANE_SEL_W);
  end

  // Sample n is lane n mod L of beat n / L
  if (LANES > 1) begin : g_lane_select
    assign lane_select = LANES'(1) << sample_q[LANE_SEL_W-1:0];
  end else begin : g_lane_single
    assign lane_select = '1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obs_q  <= 1'b0;
      lane_q <= '0;
    end else if (capture_read) begin
      obs_q  <= sel_q == REG_CAP_OBS;
      lane_q <= lane_select;
    end
  end

  always_comb begin
    capture_word = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_q[lane]) begin
        capture_word = obs_q ? cap_rd_rsp.obs[lane] : cap_rd_rsp.tx[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------

  logic stats_clear;

  always_comb begin
    cap_cmd         = '0;
    cap_cmd.arm     = cmd_done && wdata_q[CMD_ARM];
    cap_cmd.disarm  = cmd_done && wdata_q[CMD_DISARM];
    cap_cmd.trigger = cmd_done && wdata_q[CMD_TRIGGER];
    cap_cmd.align   = cmd_done && wdata_q[CMD_ALIGN];
  end

  assign align_start = cmd_done && wdata_q[CMD_ALIGN];
  assign stats_clear = cmd_done && wdata_q[CMD_STATS_CLEAR];

  // ---------------------------------------------------------------------------
  // Control and settings
  // ---------------------------------------------------------------------------

  logic write_ctrl;

  assign write_ctrl = write_done && sel_q == REG_CTRL;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass   <= 1'b1;
      tx_tap_q <= 1'b0;
    end else if (write_ctrl) begin
      bypass   <= wdata_q[CTRL_BYPASS];
      tx_tap_q <= wdata_q[CTRL_TX_TAP];
    end
  end

  // A write-back comes only while an alignment runs, when the same
  // registers refuse APB writes, so the two never meet.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_cfg.trigger <= TRIG_SOFTWARE;
      cap_cfg.level   <= LEVEL_RESET;
      cap_cfg.idelay  <= '0;
      cap_cfg.fdelay  <= '0;
      cap_cfg.gain.i  <= GAIN_ONE;
      cap_cfg.gain.q  <= '0;
    end else if (write_back.valid) begin
      cap_cfg.idelay <= write_back.idelay;
      cap_cfg.fdelay <= write_back.fdelay;
      cap_cfg.gain   <= write_back.gain;
    end else if (write_done) begin
      unique case (sel_q)
        REG_CAP_CTRL: cap_cfg.trigger <= wdata_q[TRIG_W-1:0];
        REG_CAP_LEVEL: cap_cfg.level <= wdata_q[AMP_W-1:0];
        REG_CAP_DELAY: begin
          cap_cfg.idelay <= wdata_q[IDELAY_W-1:0];
          cap_cfg.fdelay <= wdata_q[DELAY_FRAC_LSB+:FDELAY_W];
        end
        REG_CAP_GAIN_I: cap_cfg.gain.i <= wdata_q[GAIN_W-1:0];
        REG_CAP_GAIN_Q: cap_cfg.gain.q <= wdata_q[GAIN_W-1:0];
        default: ;
      endcase
    end
  end

  assign cap_cfg.tap = tx_tap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_cfg.write_back <= 1'b0;
      align_cfg.lag_first  <= '0;
      align_cfg.lag_count  <= LAG_COUNT_RESET;
      align_cfg.floor      <= FLOOR_RESET;
    end else if (write_done) begin
      unique case (sel_q)
        REG_ALIGN_CTRL: align_cfg.write_back <= wdata_q[0];
        REG_ALIGN_RANGE: begin
          align_cfg.lag_first <= wdata_q[LAG_W-1:0];
          align_cfg.lag_count <= wdata_q[RANGE_COUNT_LSB+:LAG_COUNT_W];
        end
        REG_ALIGN_FLOOR: align_cfg.floor <= wdata_q[METRIC_W-1:0];
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Alignment state and result
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_running_q <= 1'b0;
      align_valid_q   <= 1'b0;
      result_q        <= '0;
    end else if (align_start) begin
      align_running_q <= 1'b1;
      align_valid_q   <= 1'b0;
    end else if (align_status.done) begin
      align_running_q <= 1'b0;
      align_valid_q   <= 1'b1;
      result_q        <= align_status.result;
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics and interrupts
  // ---------------------------------------------------------------------------

  logic             align_not_found;
  logic             irq_clear_write;
  logic             irq_mask_write;
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_mask;

  assign align_not_found = align_status.done && align_status.result.not_found;
  assign irq_clear_write = write_done && sel_q == REG_IRQ_CLEAR;
  assign irq_mask_write  = write_done && sel_q == REG_IRQ_MASK;

  kcf_dpd_stats #(
      .CFG  (CFG),
      .IRQ_W(IRQ_W)
  ) u_stats (
      .clk            (clk),
      .rst_n          (rst_n),
      .saturated      (saturated),
      .sat_valid      (sat_valid),
      .capture_done   (cap_status.done),
      .capture_abort  (cap_status.aborting),
      .swap_done      (swap_done),
      .swap_refused   (swap_refused),
      .align_done     (align_status.done),
      .align_not_found(align_not_found),
      .clear          (stats_clear),
      .irq_clear      (irq_clear_write),
      .irq_mask_write (irq_mask_write),
      .irq_wdata      (wdata_q[IRQ_W-1:0]),
      .saturated_count(saturated_count),
      .capture_count  (capture_count),
      .abort_count    (abort_count),
      .swap_count     (swap_count),
      .irq_status     (irq_status),
      .irq_mask       (irq_mask),
      .irq            (irq)
  );

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  logic [PDATA_W-1:0] status_word;
  logic [PDATA_W-1:0] register_word;

  always_comb begin
    status_word     = '0;
    status_word[0]  = lut_status.active_bank;
    status_word[1]  = lut_status.pending;
    status_word[2]  = swap_refused_q;
    status_word[4]  = cap_status.armed;
    status_word[5]  = cap_status.capturing;
    status_word[6]  = cap_status.valid;
    status_word[7]  = cap_status.aborted;
    status_word[8]  = align_busy;
    status_word[9]  = align_valid_q;
    status_word[10] = align_valid_q && result_q.not_found;
  end

  always_comb begin
    register_word = '0;
    unique case (sel_q)
      REG_ID: register_word = ID_VALUE;
      REG_BUILD: register_word = BUILD_VALUE;
      REG_LATENCY: register_word = LATENCY_VALUE;
      REG_CTRL: begin
        register_word[CTRL_BYPASS] = bypass;
        register_word[CTRL_TX_TAP] = tx_tap_q;
      end
      REG_STATUS: register_word = status_word;
      REG_IRQ_STATUS: register_word[IRQ_W-1:0] = irq_status;
      REG_IRQ_MASK: register_word[IRQ_W-1:0] = irq_mask;
      REG_STAT_SATURATED: register_word = saturated_count;
      REG_STAT_CAPTURES: register_word = capture_count;
      REG_STAT_ABORTS: register_word = abort_count;
      REG_STAT_SWAPS: register_word = swap_count;
      REG_CAP_CTRL: register_word[TRIG_W-1:0] = cap_cfg.trigger;
      REG_CAP_LEVEL: register_word[AMP_W-1:0] = cap_cfg.level;
      REG_CAP_DELAY: begin
        register_word[IDELAY_W-1:0] = cap_cfg.idelay;
        register_word[DELAY_FRAC_LSB+:FDELAY_W] = cap_cfg.fdelay;
      end
      REG_CAP_GAIN_I: register_word[GAIN_W-1:0] = cap_cfg.gain.i;
      REG_CAP_GAIN_Q: register_word[GAIN_W-1:0] = cap_cfg.gain.q;
      REG_ALIGN_CTRL: register_word[0] = align_cfg.write_back;
      REG_ALIGN_RANGE: begin
        register_word[LAG_W-1:0] = align_cfg.lag_first;
        register_word[RANGE_COUNT_LSB+:LAG_COUNT_W] = align_cfg.lag_count;
      end
      REG_ALIGN_FLOOR: register_word[METRIC_W-1:0] = align_cfg.floor;
      REG_ALIGN_LAG: begin
        register_word[LAG_W-1:0] = result_q.lag;
        register_word[LAG_FRAC_LSB+:FDELAY_W] = result_q.frac;
      end
      REG_ALIGN_GAIN_I: register_word[GAIN_W-1:0] = result_q.gain.i;
      REG_ALIGN_GAIN_Q: register_word[GAIN_W-1:0] = result_q.gain.q;
      REG_ALIGN_METRIC: register_word[METRIC_W-1:0] = result_q.metric;
      default: register_word = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // APB response
  // ---------------------------------------------------------------------------

  logic capture_done;

  assign capture_done = apb_state == APB_CAPTURE && capture_wait_q[RD_LAT-1];

  always_comb begin
    pready  = 1'b0;
    pslverr = 1'b0;
    prdata  = '0;
    unique case (apb_state)
      APB_ACCESS: begin
        pready  = !table_access && !capture_read;
        pslverr = access_error;
        if (!write_q && !access_error) prdata = register_word;
      end
      APB_TABLE: begin
        pready  = 1'b1;
        pslverr = lut_rsp.refused;
        if (!write_q && !lut_rsp.refused) prdata = lut_rsp.rdata;
      end
      APB_CAPTURE: begin
        pready = capture_done;
        if (capture_done) prdata = capture_word;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions

  // APB protocol at the port
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable);

  a_transfer_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pready |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_rdata_on_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    prdata != '0 |-> pready && !pwrite && !pslverr);

  a_capture_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_state != APB_IDLE |-> pwrite == write_q && pwdata == wdata_q);

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_state == APB_ACCESS |-> ##[0:RD_LAT] pready);

  // Table unit port
  a_lut_response :
  assert property (@(posedge clk) disable iff (!rst_n) lut_req.valid |=> lut_rsp.valid);

  a_lut_no_stray_response :
  assert property (@(posedge clk) disable iff (!rst_n) lut_rsp.valid |-> $past(lut_req.valid));

  a_lut_read_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) table_done && !write_q |-> !lut_rsp.refused);

  a_lut_write_refused_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_done && write_q && lut_op_q != LUT_SWAP && lut_rsp.refused |-> lut_pending_q);

  a_lut_branch_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    lut_req.valid && lut_req.op != LUT_SWAP |-> 32'(lut_req.branch) < BRANCHES);

  a_lut_entry_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    lut_req.valid && lut_req.op inside {LUT_TABLE_WRITE, LUT_TABLE_READ}
    |-> 32'(lut_req.entry) < ENTRIES);

  // The request copy stands for the access cycle of a table transfer
  a_lut_request_access :
  assert property (@(posedge clk) disable iff (!rst_n) lut_req.valid |-> access_cycle && !error_q);

  a_lut_request_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    lut_req.valid |-> lut_req.op == lut_op_q && lut_req.wdata == wdata_q
      && (lut_req.op inside {LUT_TABLE_WRITE, LUT_SETTING_WRITE, LUT_SWAP}) == write_q);

  a_lut_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) lut_req.valid |=> $stable(
      {lut_req.op, lut_req.branch, lut_req.entry, lut_req.comp, lut_req.wdata}
  ));

  a_lut_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) lut_req.valid |-> !$isunknown(
      {lut_req.op, lut_req.branch, lut_req.entry, lut_req.comp}
  ));

  // Capture window port
  a_capture_response :
  assert property (@(posedge clk) disable iff (!rst_n) cap_rd_req.valid |-> ##RD_LAT cap_rd_rsp.valid);

  a_capture_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    cap_rd_req.valid |-> !cap_status.armed && !cap_status.capturing && !align_status.busy);

  // Commands and write-back
  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {cap_cmd.arm, cap_cmd.disarm, cap_cmd.trigger, align_start, stats_clear, lut_req.valid}
  ));

  a_align_start_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    align_start |-> cap_status.valid && !cap_status.capturing && !align_busy);

  a_write_back_in_alignment :
  assert property (@(posedge clk) disable iff (!rst_n) write_back.valid |-> align_busy);

  a_write_back_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_back.valid |-> !(write_done && (capture_setting || sel_q == REG_CTRL)));

  a_disarm_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    access_cycle && write_q && sel_q == REG_CMD && !error_q && wdata_q[CMD_DISARM]
    |-> cap_cmd.disarm && !pslverr);

  a_disarm_frees_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
    cap_cmd.disarm |=> !cap_status.armed && !cap_status.capturing);

  a_settings_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    capture_busy && !write_back.valid |=> $stable(
      cap_cfg
  ));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
