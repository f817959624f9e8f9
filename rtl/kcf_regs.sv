// =============================================================================
// kcf_regs.sv
// APB4 register file, carrier table and statistics
// =============================================================================

module kcf_regs #(
    parameter kcf_pkg::kcf_cfg_t CFG         = kcf_pkg::KCF_CFG,
    parameter type               proto_req_t = kcf_pkg::kcf_proto_req_t,
    parameter type               proto_rsp_t = kcf_pkg::kcf_proto_rsp_t
) (
    input  logic                                                                clk,
    input  logic                                                                rst_n,
    input  logic                                                                en,
    input  logic                                                                psel,
    input  logic                                                                penable,
    input  logic                                                                pwrite,
    input  logic                   [               11:0]                        paddr,
    input  logic                   [               31:0]                        pwdata,
    input  logic                   [                3:0]                        pstrb,
    output logic                                                                pready,
    output logic                   [               31:0]                        prdata,
    output logic                                                                pslverr,
    output kcf_pkg::kcf_dpctl_t                                                 ctl_active,
    output kcf_pkg::kcf_dpctl_t                                                 ctl_shadow,
    output kcf_pkg::kcf_levels_t                                                level_active,
    output kcf_pkg::kcf_levels_t                                                level_shadow,
    output kcf_pkg::kcf_carrier_t  [   CFG.carriers-1:0]                        table_active,
    output kcf_pkg::kcf_carrier_t  [   CFG.carriers-1:0]                        table_shadow,
    output kcf_pkg::kcf_fairctl_t                                               fairctl,
    output logic                   [      CFG.slots-1:0][kcf_pkg::ENERGY_W-1:0] slot_energy,
    output kcf_pkg::kcf_bands_t                                                 act_band,
    output logic                                                                commit_pending,
    output logic                                                                commit_request,
    input  logic                                                                commit_apply,
    output proto_req_t                                                          proto_req,
    input  proto_rsp_t                                                          proto_rsp,
    input  logic                   [      CFG.slots-1:0]                        slots_in_use,
    input  logic                                                                bank_valid,
    input  logic                                                                active_bank,
    input  logic                                                                building,
    input  logic                                                                pulse_ready,
    input  logic                   [kcf_pkg::COEF_W-1:0]                        center_i,
    input  logic                   [kcf_pkg::COEF_W-1:0]                        center_q,
    input  logic                   [   CFG.carriers-1:0][   kcf_pkg::PWR_W-1:0] car_power,
    input  logic                   [   CFG.carriers-1:0][   kcf_pkg::EVM_W-1:0] car_evm,
    input  logic                   [   CFG.carriers-1:0][kcf_pkg::WEIGHT_W-1:0] car_weight,
    input  logic                   [   CFG.carriers-1:0][  kcf_pkg::LOGW_W-1:0] car_logw,
    input  logic                                                                evt_overrun,
    input  logic                                                                evt_missing_report,
    input  logic                                                                evt_zero_power,
    input  logic                                                                evt_sideband_index,
    input  logic                                                                evt_short_window,
    input  logic                                                                evt_quiet_window,
    input  logic                                                                evt_empty_band,
    input  kcf_pkg::kcf_peak_evt_t [ CFG.iterations-1:0]                        peak_evt,
    input  kcf_pkg::kcf_over_evt_t                                              over_evt,
    input  logic                                                                out_win
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned CARRIERS = CFG.carriers;
  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned ITERATIONS = CFG.iterations;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned ADDR_W = 12;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned WORD_W = 7;
  localparam int unsigned STEP_W = 16;
  localparam int unsigned FLAGS_W = 8;
  localparam int unsigned CARRIER_SEL_W = (CARRIERS > 1) ? $clog2(CARRIERS) : 1;
  localparam int unsigned SLOT_SEL_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned ITER_SEL_W = (ITERATIONS > 1) ? $clog2(ITERATIONS) : 1;

  if (CARRIERS > 16 || SLOTS > 2 ** SLOT_IDX_W || ITERATIONS > 4) begin : g_map_check
    $error("build does not fit the register map");
  end

  // Fixed values
  localparam logic [DATA_W-1:0] ID_VALUE = 32'h4B43_4601;
  localparam logic [DATA_W-1:0] BUILD_VALUE = {
    11'd0, 5'(CFG.slots), 4'(CFG.carriers), 4'(CFG.generators), 4'(CFG.iterations), 4'(CFG.lanes)
  };
  localparam logic [DATA_W-1:0] LATENCY_VALUE = DATA_W'(block_lat(CFG));

  // Reset values
  localparam logic [THR_W-1:0] THRESHOLD_RESET = 16'h8000;
  localparam logic [GUARD_W-1:0] GUARD_RESET = 7'd16;
  localparam logic [STEP_W-1:0] STEP_RESET = 16'h2000;
  localparam logic [LOGW_W-1:0] FLOOR_RESET = 16'hE000;
  localparam logic [LOGW_W-1:0] CEILING_RESET = 16'h2000;
  localparam logic [BUDGET_W-1:0] BUDGET_RESET = 16'h1000;
  localparam logic [LEVEL_W-1:0] LEVEL_MAX = 16'h8000;

  // Levels of 0.95 in the first two iterations and 1.0 in the third
  function automatic kcf_levels_t level_reset();
    for (int i = 0; i < ITERATIONS; i++) begin
      level_reset[i] = (i < 2) ? LEVEL_W'(16'h799A) : LEVEL_W'(16'h8000);
    end
  endfunction

  localparam kcf_dpctl_t DPCTL_RESET = '{
      enable: 1'b0,
      threshold: THRESHOLD_RESET,
      guard: GUARD_RESET
  };

  localparam kcf_levels_t LEVEL_RESET = level_reset();

  localparam kcf_carrier_t CARRIER_RESET = '{
      enable: 1'b0,
      slot: '0,
      budget: BUDGET_RESET,
      offset: '0
  };

  localparam kcf_fairctl_t FAIRCTL_RESET = '{
      floor_lw: FLOOR_RESET,
      ceiling_lw: CEILING_RESET,
      step: STEP_RESET
  };

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------

  // Address bits 11 to 8
  localparam logic [3:0] REGION_CORE = 4'h0;
  localparam logic [3:0] REGION_TABLE = 4'h1;
  localparam logic [3:0] REGION_ACTIVE = 4'h2;
  localparam logic [3:0] REGION_ENERGY = 4'h3;
  localparam logic [3:0] REGION_REPORT = 4'h4;
  localparam logic [3:0] REGION_STATS = 4'h5;

  // Address bits 7 to 0 of the core region
  localparam logic [7:0] ADDR_ID = 8'h00;
  localparam logic [7:0] ADDR_BUILD = 8'h04;
  localparam logic [7:0] ADDR_LATENCY = 8'h08;
  localparam logic [7:0] ADDR_CTRL = 8'h10;
  localparam logic [7:0] ADDR_STATUS = 8'h14;
  localparam logic [7:0] ADDR_FLAGS = 8'h18;
  localparam logic [7:0] ADDR_DP_ENABLE = 8'h20;
  localparam logic [7:0] ADDR_DP_THRESHOLD = 8'h24;
  localparam logic [7:0] ADDR_DP_GUARD = 8'h28;
  localparam logic [7:0] ADDR_ACT_ENABLE = 8'h30;
  localparam logic [7:0] ADDR_ACT_THRESHOLD = 8'h34;
  localparam logic [7:0] ADDR_ACT_GUARD = 8'h38;
  localparam logic [7:0] ADDR_FAIR_STEP = 8'h40;
  localparam logic [7:0] ADDR_FAIR_FLOOR = 8'h44;
  localparam logic [7:0] ADDR_FAIR_CEILING = 8'h48;
  localparam logic [7:0] ADDR_PROTO_ADDR = 8'h50;
  localparam logic [7:0] ADDR_PROTO_DATA = 8'h54;
  localparam logic [7:0] ADDR_PULSE_CENTER = 8'h60;
  localparam logic [7:0] ADDR_WINDOW_COUNT = 8'h64;
  localparam logic [3:0] ROW_DP_LEVEL = 4'h7;  // 0x070 + 4i
  localparam logic [3:0] ROW_ACT_LEVEL = 4'h8;  // 0x080 + 4i

  // Address bits 3 to 2 of a carrier entry
  localparam logic [1:0] ENTRY_OFFSET = 2'd0;
  localparam logic [1:0] ENTRY_CONFIG = 2'd1;
  localparam logic [1:0] ENTRY_BUDGET = 2'd2;
  localparam logic [1:0] ENTRY_POWER = 2'd0;
  localparam logic [1:0] ENTRY_EVM = 2'd1;
  localparam logic [1:0] ENTRY_WEIGHT = 2'd2;
  localparam logic [1:0] ENTRY_LOGW = 2'd3;

  // Address bits 4 to 2 of an iteration block
  localparam logic [2:0] COUNT_ACCEPTED_LAST = 3'd0;
  localparam logic [2:0] COUNT_MERGED_LAST = 3'd1;
  localparam logic [2:0] COUNT_DROPPED_LAST = 3'd2;
  localparam logic [2:0] COUNT_ACCEPTED_TOTAL = 3'd4;
  localparam logic [2:0] COUNT_MERGED_TOTAL = 3'd5;
  localparam logic [2:0] COUNT_DROPPED_TOTAL = 3'd6;

  // Address bits 7 to 6 of a slot register
  localparam logic [1:0] ROW_SLOT_ENERGY = 2'd0;
  localparam logic [1:0] ROW_SLOT_WIDTH = 2'd1;

  // Address bits 7 to 0 of the residual counters
  localparam logic [7:0] ADDR_RESIDUAL_LAST = 8'h80;
  localparam logic [7:0] ADDR_RESIDUAL_TOTAL = 8'h84;

  // Register fields
  localparam int unsigned CTRL_COMMIT = 0;
  localparam int unsigned CTRL_STATS_CLEAR = 1;
  localparam int unsigned FLAG_OVERRUN = 0;
  localparam int unsigned FLAG_MISSING_REPORT = 1;
  localparam int unsigned FLAG_ZERO_POWER = 2;
  localparam int unsigned FLAG_PROTO_REFUSED = 3;
  localparam int unsigned FLAG_SIDEBAND_INDEX = 4;
  localparam int unsigned FLAG_SHORT_WINDOW = 5;
  localparam int unsigned FLAG_QUIET_WINDOW = 6;
  localparam int unsigned FLAG_EMPTY_BAND = 7;
  localparam int unsigned CONFIG_SLOT_LSB = 8;
  localparam int unsigned PROTO_SLOT_LSB = 8;

  typedef enum logic [2:0] {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_SH,
    ACCESS_W1S,
    ACCESS_W1C
  } access_e;

  typedef enum logic [2:0] {
    APB_IDLE,
    APB_ACCESS,
    APB_PROTO_REQ,
    APB_PROTO_DATA,
    APB_RESPOND
  } apb_state_e;

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------

  logic    [      FLAGS_W-1:0]              flags_q;
  logic    [   SLOT_IDX_W-1:0]              proto_slot_q;
  logic    [        SLOTS-1:0][WIDTH_W-1:0] slot_width_q;
  logic    [       WORD_W-1:0]              proto_word_q;

  logic    [   ITERATIONS-1:0][COUNT_W-1:0] accepted_last;
  logic    [   ITERATIONS-1:0][COUNT_W-1:0] merged_last;
  logic    [   ITERATIONS-1:0][COUNT_W-1:0] dropped_last;
  logic    [   ITERATIONS-1:0][COUNT_W-1:0] accepted_total;
  logic    [   ITERATIONS-1:0][COUNT_W-1:0] merged_total;
  logic    [   ITERATIONS-1:0][COUNT_W-1:0] dropped_total;
  logic    [      COUNT_W-1:0]              residual_last;
  logic    [      COUNT_W-1:0]              residual_total;
  logic    [      COUNT_W-1:0]              window_count;

  // ---------------------------------------------------------------------------
  // Address decode and read data
  // ---------------------------------------------------------------------------

  logic    [              3:0]              region;
  logic    [CARRIER_SEL_W-1:0]              carrier_sel;
  logic    [   SLOT_SEL_W-1:0]              slot_sel;
  logic    [   ITER_SEL_W-1:0]              iteration_sel;
  logic    [   ITER_SEL_W-1:0]              level_sel;
  logic                                     carrier_hit;
  logic                                     slot_hit;
  logic                                     energy_hit;
  logic                                     width_hit;
  logic                                     iteration_hit;
  logic                                     level_hit;

  logic                                     map_hit;
  access_e                                  map_access;
  logic    [       DATA_W-1:0]              map_rdata;
  logic                                     guard_invalid;
  logic                                     config_invalid;
  logic                                     level_invalid;
  logic                                     value_invalid;
  logic                                     strobe_invalid;
  logic                                     latch_error;

  assign region        = paddr[11:8];
  assign carrier_sel   = paddr[4+:CARRIER_SEL_W];
  assign slot_sel      = paddr[2+:SLOT_SEL_W];
  assign iteration_sel = paddr[5+:ITER_SEL_W];
  assign carrier_hit   = 32'(paddr[7:4]) < CARRIERS;
  assign slot_hit      = 32'(paddr[5:2]) < SLOTS;
  assign energy_hit    = slot_hit && paddr[7:6] == ROW_SLOT_ENERGY;
  assign width_hit     = slot_hit && paddr[7:6] == ROW_SLOT_WIDTH;
  assign iteration_hit = !paddr[7] && 32'(paddr[6:5]) < ITERATIONS;
  assign level_sel     = paddr[2+:ITER_SEL_W];
  assign level_hit     = 32'(paddr[3:2]) < ITERATIONS;

  always_comb begin
    map_hit    = 1'b0;
    map_access = ACCESS_RO;
    map_rdata  = '0;

    if (paddr[1:0] == 2'b00) begin
      unique case (region)
        REGION_CORE: begin
          map_hit = 1'b1;
          unique case (paddr[7:0])
            ADDR_ID: map_rdata = ID_VALUE;
            ADDR_BUILD: map_rdata = BUILD_VALUE;
            ADDR_LATENCY: map_rdata = LATENCY_VALUE;
            ADDR_CTRL: begin
              map_access = ACCESS_W1S;
              map_rdata[CTRL_COMMIT] = commit_pending;
            end
            ADDR_STATUS: map_rdata[3:0] = {active_bank, pulse_ready, building, bank_valid};
            ADDR_FLAGS: begin
              map_access = ACCESS_W1C;
              map_rdata[FLAGS_W-1:0] = flags_q;
            end
            ADDR_DP_ENABLE: begin
              map_access   = ACCESS_SH;
              map_rdata[0] = ctl_shadow.enable;
            end
            ADDR_DP_THRESHOLD: begin
              map_access = ACCESS_SH;
              map_rdata[THR_W-1:0] = ctl_shadow.threshold;
            end
            ADDR_DP_GUARD: begin
              map_access = ACCESS_SH;
              map_rdata[GUARD_W-1:0] = ctl_shadow.guard;
            end
            ADDR_ACT_ENABLE: map_rdata[0] = ctl_active.enable;
            ADDR_ACT_THRESHOLD: map_rdata[THR_W-1:0] = ctl_active.threshold;
            ADDR_ACT_GUARD: map_rdata[GUARD_W-1:0] = ctl_active.guard;
            ADDR_FAIR_STEP: begin
              map_access = ACCESS_RW;
              map_rdata[STEP_W-1:0] = fairctl.step;
            end
            ADDR_FAIR_FLOOR: begin
              map_access = ACCESS_RW;
              map_rdata[LOGW_W-1:0] = fairctl.floor_lw;
            end
            ADDR_FAIR_CEILING: begin
              map_access = ACCESS_RW;
              map_rdata[LOGW_W-1:0] = fairctl.ceiling_lw;
            end
            ADDR_PROTO_ADDR: begin
              map_access = ACCESS_RW;
              map_rdata[PROTO_SLOT_LSB+:SLOT_IDX_W] = proto_slot_q;
              map_rdata[WORD_W-1:0] = proto_word_q;
            end
            ADDR_PROTO_DATA: map_access = ACCESS_RW;
            ADDR_PULSE_CENTER: map_rdata = {center_q, center_i};
            ADDR_WINDOW_COUNT: map_rdata = window_count;
            default: begin
              map_hit = 1'b0;
              if (paddr[7:4] == ROW_DP_LEVEL && level_hit) begin
                map_hit = 1'b1;
                map_access = ACCESS_SH;
                map_rdata[LEVEL_W-1:0] = level_shadow[level_sel];
              end else if (paddr[7:4] == ROW_ACT_LEVEL && level_hit) begin
                map_hit = 1'b1;
                map_rdata[LEVEL_W-1:0] = level_active[level_sel];
              end
            end
          endcase
        end

        REGION_TABLE: begin
          if (carrier_hit) begin
            map_hit    = 1'b1;
            map_access = ACCESS_SH;
            unique case (paddr[3:2])
              ENTRY_OFFSET: map_rdata = table_shadow[carrier_sel].offset;
              ENTRY_CONFIG: begin
                map_rdata[0] = table_shadow[carrier_sel].enable;
                map_rdata[CONFIG_SLOT_LSB+:SLOT_IDX_W] = table_shadow[carrier_sel].slot;
              end
              ENTRY_BUDGET: map_rdata[BUDGET_W-1:0] = table_shadow[carrier_sel].budget;
              default: map_hit = 1'b0;
            endcase
          end
        end

        REGION_ACTIVE: begin
          if (carrier_hit) begin
            map_hit = 1'b1;
            unique case (paddr[3:2])
              ENTRY_OFFSET: map_rdata = table_active[carrier_sel].offset;
              ENTRY_CONFIG: begin
                map_rdata[0] = table_active[carrier_sel].enable;
                map_rdata[CONFIG_SLOT_LSB+:SLOT_IDX_W] = table_active[carrier_sel].slot;
              end
              ENTRY_BUDGET: map_rdata[BUDGET_W-1:0] = table_active[carrier_sel].budget;
              default: map_hit = 1'b0;
            endcase
          end
        end

        REGION_ENERGY: begin
          if (energy_hit) begin
            map_hit    = 1'b1;
            map_access = ACCESS_RW;
            map_rdata[ENERGY_W-1:0] = slot_energy[slot_sel];
          end else if (width_hit) begin
            map_hit    = 1'b1;
            map_access = ACCESS_RW;
            map_rdata[WIDTH_W-1:0] = slot_width_q[slot_sel];
          end
        end

        REGION_REPORT: begin
          if (carrier_hit) begin
            map_hit = 1'b1;
            unique case (paddr[3:2])
              ENTRY_POWER: map_rdata = car_power[carrier_sel];
              ENTRY_EVM: map_rdata[EVM_W-1:0] = car_evm[carrier_sel];
              ENTRY_WEIGHT: map_rdata[WEIGHT_W-1:0] = car_weight[carrier_sel];
              ENTRY_LOGW: map_rdata[LOGW_W-1:0] = car_logw[carrier_sel];
              default: map_hit = 1'b0;
            endcase
          end
        end

        REGION_STATS: begin
          if (iteration_hit) begin
            map_hit = 1'b1;
            unique case (paddr[4:2])
              COUNT_ACCEPTED_LAST: map_rdata = accepted_last[iteration_sel];
              COUNT_MERGED_LAST: map_rdata = merged_last[iteration_sel];
              COUNT_DROPPED_LAST: map_rdata = dropped_last[iteration_sel];
              COUNT_ACCEPTED_TOTAL: map_rdata = accepted_total[iteration_sel];
              COUNT_MERGED_TOTAL: map_rdata = merged_total[iteration_sel];
              COUNT_DROPPED_TOTAL: map_rdata = dropped_total[iteration_sel];
              default: map_hit = 1'b0;
            endcase
          end else if (paddr[7:0] == ADDR_RESIDUAL_LAST) begin
            map_hit   = 1'b1;
            map_rdata = residual_last;
          end else if (paddr[7:0] == ADDR_RESIDUAL_TOTAL) begin
            map_hit   = 1'b1;
            map_rdata = residual_total;
          end
        end

        default: map_hit = 1'b0;
      endcase
    end
  end

  // Range checks see only the defined bits of a field
  assign guard_invalid  = region == REGION_CORE && paddr[7:0] == ADDR_DP_GUARD &&
                          (pwdata[GUARD_W-1:0] < GUARD_W'(GUARD_MIN) ||
                           pwdata[GUARD_W-1:0] > GUARD_W'(GUARD_MAX));
  assign config_invalid = region == REGION_TABLE && paddr[3:2] == ENTRY_CONFIG &&
                          32'(pwdata[CONFIG_SLOT_LSB+:SLOT_IDX_W]) >= SLOTS;
  assign level_invalid  = region == REGION_CORE && paddr[7:4] == ROW_DP_LEVEL &&
                          pwdata[LEVEL_W-1:0] > LEVEL_MAX;

  assign value_invalid = guard_invalid || config_invalid || level_invalid;
  assign strobe_invalid = pstrb != 4'hF;
  assign latch_error    = !map_hit ||
                          (pwrite && (strobe_invalid || map_access == ACCESS_RO || value_invalid));

  // ---------------------------------------------------------------------------
  // Transfer capture
  // ---------------------------------------------------------------------------

  // Decode and write data are captured in the setup phase, so the access
  // phase works from flops only. A transfer whose setup phase fell inside
  // reset is captured in its first access cycle and answered one cycle later.
  apb_state_e              apb_state;
  logic       [ADDR_W-1:0] addr_q;
  logic                    write_q;
  logic       [DATA_W-1:0] wdata_q;
  logic                    error_q;
  logic                    shadow_q;
  logic                    proto_q;
  logic                    slot_q;
  logic                    beyond_q;
  logic       [DATA_W-1:0] prdata_q;
  logic                    capture;

  assign capture = apb_state == APB_IDLE && psel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_q   <= '0;
      write_q  <= 1'b0;
      wdata_q  <= '0;
      error_q  <= 1'b0;
      shadow_q <= 1'b0;
      proto_q  <= 1'b0;
      slot_q   <= 1'b0;
      beyond_q <= 1'b0;
    end else if (capture) begin
      addr_q   <= paddr;
      write_q  <= pwrite;
      wdata_q  <= pwdata;
      error_q  <= latch_error;
      shadow_q <= map_hit && map_access == ACCESS_SH;
      proto_q  <= map_hit && region == REGION_CORE && paddr[7:0] == ADDR_PROTO_DATA;
      slot_q   <= map_hit && region == REGION_ENERGY;
      beyond_q <= 32'(proto_slot_q) >= SLOTS;
    end
  end

  // ---------------------------------------------------------------------------
  // Access phase
  // ---------------------------------------------------------------------------

  logic proto_slot_busy;
  logic slot_busy;
  logic proto_refused;
  logic slot_refused;
  logic refused;
  logic commit_blocked;
  logic access_error;
  logic access_cycle;
  logic write_done;

  assign proto_slot_busy = slots_in_use[proto_slot_q[SLOT_SEL_W-1:0]];
  assign slot_busy       = slots_in_use[addr_q[2+:SLOT_SEL_W]];
  assign proto_refused   = proto_q && (beyond_q || (write_q && proto_slot_busy));
  assign slot_refused    = slot_q && write_q && slot_busy;
  assign refused         = !error_q && (proto_refused || slot_refused);
  assign commit_blocked  = shadow_q && write_q && commit_pending;
  assign access_error    = error_q || refused || commit_blocked;
  assign access_cycle    = apb_state == APB_ACCESS;
  assign write_done      = access_cycle && write_q && !access_error && !proto_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state <= APB_IDLE;
    end else begin
      unique case (apb_state)
        APB_IDLE: begin
          if (psel) begin
            apb_state <= APB_ACCESS;
          end
        end
        APB_ACCESS: begin
          if (proto_q && !access_error) begin
            apb_state <= APB_PROTO_REQ;
          end else begin
            apb_state <= APB_IDLE;
          end
        end
        APB_PROTO_REQ: begin
          if (proto_rsp.ready) begin
            apb_state <= write_q ? APB_RESPOND : APB_PROTO_DATA;
          end
        end
        APB_PROTO_DATA: apb_state <= APB_RESPOND;
        APB_RESPOND: apb_state <= APB_IDLE;
        default: apb_state <= APB_IDLE;
      endcase
    end
  end

  // Read data is nonzero only in the cycle that completes a read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q <= '0;
    end else if (capture) begin
      prdata_q <= pwrite ? '0 : map_rdata;
    end else if (apb_state == APB_PROTO_DATA) begin
      prdata_q <= proto_rsp.rdata;
    end else begin
      prdata_q <= '0;
    end
  end

  assign pready  = (access_cycle && (!proto_q || access_error)) || apb_state == APB_RESPOND;
  assign pslverr = access_cycle && access_error;
  assign prdata  = prdata_q;

  // ---------------------------------------------------------------------------
  // Prototype memory window
  // ---------------------------------------------------------------------------

  logic proto_addr_write;
  logic proto_issue;

  assign proto_addr_write = write_done && addr_q == {REGION_CORE, ADDR_PROTO_ADDR};
  assign proto_issue      = access_cycle && proto_q && !access_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proto_slot_q <= '0;
      proto_word_q <= '0;
    end else if (proto_addr_write) begin
      proto_slot_q <= wdata_q[PROTO_SLOT_LSB+:SLOT_IDX_W];
      proto_word_q <= wdata_q[WORD_W-1:0];
    end else if (apb_state == APB_PROTO_REQ && proto_rsp.ready) begin
      proto_word_q <= proto_word_q + WORD_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Prototype request
  // ---------------------------------------------------------------------------

  // Only the request valid is reset. The write flag, word and data drive the
  // RAM, and clearing them in a reset near a clock edge could write a mix of
  // old and zero bits into another word.
  logic                  request_valid_q;
  logic                  request_write_q;
  logic [SLOT_IDX_W-1:0] request_slot_q;
  logic [    WORD_W-1:0] request_word_q;
  logic [    DATA_W-1:0] request_wdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (proto_issue) begin
      request_valid_q <= 1'b1;
    end else if (proto_rsp.ready) begin
      request_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (proto_issue) begin
      request_write_q <= write_q;
      request_slot_q  <= proto_slot_q;
      request_word_q  <= proto_word_q;
      request_wdata_q <= wdata_q;
    end
  end

  assign proto_req.valid = request_valid_q;
  assign proto_req.write = request_write_q;
  assign proto_req.slot  = request_slot_q;
  assign proto_req.word  = request_word_q;
  assign proto_req.wdata = request_wdata_q;

  // ---------------------------------------------------------------------------
  // Control, commit and flags
  // ---------------------------------------------------------------------------

  logic               ctrl_write;
  logic               commit_start;
  logic               stats_clear;
  logic               flags_write;
  logic [FLAGS_W-1:0] flags_set;
  logic [FLAGS_W-1:0] flags_clear;

  assign ctrl_write   = write_done && addr_q == {REGION_CORE, ADDR_CTRL};
  assign commit_start = ctrl_write && wdata_q[CTRL_COMMIT] && !commit_pending;
  assign stats_clear  = ctrl_write && wdata_q[CTRL_STATS_CLEAR];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending <= 1'b0;
      commit_request <= 1'b0;
    end else begin
      commit_request <= commit_start;
      if (commit_apply) begin
        commit_pending <= 1'b0;
      end else if (commit_start) begin
        commit_pending <= 1'b1;
      end
    end
  end

  always_comb begin
    flags_set                      = '0;
    flags_set[FLAG_OVERRUN]        = evt_overrun;
    flags_set[FLAG_MISSING_REPORT] = evt_missing_report;
    flags_set[FLAG_ZERO_POWER]     = evt_zero_power;
    flags_set[FLAG_PROTO_REFUSED]  = access_cycle && refused;
    flags_set[FLAG_SIDEBAND_INDEX] = evt_sideband_index;
    flags_set[FLAG_SHORT_WINDOW]   = evt_short_window;
    flags_set[FLAG_QUIET_WINDOW]   = evt_quiet_window;
    flags_set[FLAG_EMPTY_BAND]     = evt_empty_band;
  end

  assign flags_write = write_done && addr_q == {REGION_CORE, ADDR_FLAGS};
  assign flags_clear = flags_write ? wdata_q[FLAGS_W-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q <= '0;
    end else begin
      flags_q <= (flags_q & ~flags_clear) | flags_set;
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath controls
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_shadow <= DPCTL_RESET;
    end else if (write_done && addr_q[11:8] == REGION_CORE) begin
      unique case (addr_q[7:0])
        ADDR_DP_ENABLE: ctl_shadow.enable <= wdata_q[0];
        ADDR_DP_THRESHOLD: ctl_shadow.threshold <= wdata_q[THR_W-1:0];
        ADDR_DP_GUARD: ctl_shadow.guard <= wdata_q[GUARD_W-1:0];
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_shadow <= LEVEL_RESET;
    end else if (write_done && addr_q[11:4] == {REGION_CORE, ROW_DP_LEVEL}) begin
      for (int i = 0; i < ITERATIONS; i++) begin
        if (addr_q[3:2] == 2'(i)) begin
          level_shadow[i] <= wdata_q[LEVEL_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_active <= DPCTL_RESET;
    end else if (commit_apply) begin
      ctl_active <= ctl_shadow;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_active <= LEVEL_RESET;
    end else if (commit_apply) begin
      level_active <= level_shadow;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fairctl <= FAIRCTL_RESET;
    end else if (write_done && addr_q[11:8] == REGION_CORE) begin
      unique case (addr_q[7:0])
        ADDR_FAIR_STEP: fairctl.step <= wdata_q[STEP_W-1:0];
        ADDR_FAIR_FLOOR: fairctl.floor_lw <= wdata_q[LOGW_W-1:0];
        ADDR_FAIR_CEILING: fairctl.ceiling_lw <= wdata_q[LOGW_W-1:0];
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Carrier table, slot energies and widths
  // ---------------------------------------------------------------------------

  logic table_write;
  logic energy_write;
  logic width_write;

  assign table_write  = write_done && addr_q[11:8] == REGION_TABLE;
  assign energy_write = write_done && slot_q && addr_q[7:6] == ROW_SLOT_ENERGY;
  assign width_write  = write_done && slot_q && addr_q[7:6] == ROW_SLOT_WIDTH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_shadow <= {CARRIERS{CARRIER_RESET}};
    end else if (table_write) begin
      for (int k = 0; k < CARRIERS; k++) begin
        if (addr_q[7:4] == 4'(k)) begin
          unique case (addr_q[3:2])
            ENTRY_OFFSET: table_shadow[k].offset <= wdata_q[OFFSET_W-1:0];
            ENTRY_CONFIG: begin
              table_shadow[k].enable <= wdata_q[0];
              table_shadow[k].slot   <= wdata_q[CONFIG_SLOT_LSB+:SLOT_IDX_W];
            end
            ENTRY_BUDGET: table_shadow[k].budget <= wdata_q[BUDGET_W-1:0];
            default: ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_active <= {CARRIERS{CARRIER_RESET}};
    end else if (commit_apply) begin
      table_active <= table_shadow;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_energy <= '0;
    end else if (energy_write) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (addr_q[2+:SLOT_SEL_W] == SLOT_SEL_W'(s)) begin
          slot_energy[s] <= wdata_q[ENERGY_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_width_q <= '0;
    end else if (width_write) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (addr_q[2+:SLOT_SEL_W] == SLOT_SEL_W'(s)) begin
          slot_width_q[s] <= wdata_q[WIDTH_W-1:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Carrier bands in force
  // ---------------------------------------------------------------------------

  // The upper edge adds the rounded-up half width to the centre, so each edge
  // takes one adder.
  kcf_bands_t                             band_next;
  logic       [CARRIERS-1:0][WIDTH_W-1:0] band_width;
  logic       [CARRIERS-1:0][ BAND_W-1:0] band_centre;

  always_comb begin
    for (int k = 0; k < CARRIERS; k++) begin
      band_centre[k] = BAND_W'(signed'(table_active[k].offset[OFFSET_W-1-:16]));
      band_width[k] = slot_width_q[table_active[k].slot[SLOT_SEL_W-1:0]];
      band_next[k].enable = table_active[k].enable;
      band_next[k].low = band_centre[k] - BAND_W'(band_width[k][WIDTH_W-1:1]);
      band_next[k].high    = band_centre[k] + BAND_W'(band_width[k][WIDTH_W-1:1])
                           + BAND_W'(band_width[k][0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_band <= '0;
    end else begin
      act_band <= band_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  kcf_stats #(
      .CFG    (CFG),
      .COUNT_W(COUNT_W)
  ) u_stats (
      .clk           (clk),
      .rst_n         (rst_n),
      .en            (en),
      .peak_evt      (peak_evt),
      .over_evt      (over_evt),
      .out_win       (out_win),
      .clear         (stats_clear),
      .accepted_last (accepted_last),
      .merged_last   (merged_last),
      .dropped_last  (dropped_last),
      .accepted_total(accepted_total),
      .merged_total  (merged_total),
      .dropped_total (dropped_total),
      .residual_last (residual_last),
      .residual_total(residual_total),
      .window_count  (window_count)
  );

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

  a_capture_address :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_state != APB_IDLE |-> paddr == addr_q && pwrite == write_q);

  // Commit handshake
  a_request_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) commit_request |=> !commit_request);

  a_request_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_request |-> commit_pending);

  a_apply_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) commit_apply |=> !commit_apply);

  a_apply_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_apply |-> commit_pending);

  // Prototype memory port
  a_proto_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) proto_rsp.ready |-> proto_req.valid);

  a_proto_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    proto_req.valid && !proto_rsp.ready |=> proto_req.valid && $stable(
      proto_req
  ));

  a_proto_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    proto_req.valid && proto_req.write |-> !proto_slot_busy);

  for (genvar i = 0; i < ITERATIONS; i++) begin : g_level_assert
    a_level_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      level_shadow[i] <= LEVEL_MAX && level_active[i] <= LEVEL_MAX);
  end

  a_proto_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    proto_req.valid |-> 32'(proto_req.slot) < SLOTS);

  // The request copy stands for the access state and the transfer registers
  a_request_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    proto_req.valid == (apb_state == APB_PROTO_REQ));

  a_request_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    proto_req.valid |-> proto_req.write == write_q && proto_req.slot == proto_slot_q &&
      proto_req.word == proto_word_q && proto_req.wdata == wdata_q);

  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) proto_req.valid |-> !$isunknown(
      {proto_req.write, proto_req.slot, proto_req.word}
  ));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
