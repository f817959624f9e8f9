// =============================================================================
// kcf_dpd_pkg.sv
// DPD build configuration, numeric formats and transfer types
// =============================================================================

package kcf_dpd_pkg;

  // ---------------------------------------------------------------------------
  // Build configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    int unsigned lanes;
    int unsigned branches;
  } kcf_dpd_cfg_t;

  // Each build elaborates only one of the two configurations
  /* verilator lint_off UNUSEDPARAM */
  localparam kcf_dpd_cfg_t KCF_DPD_CFG_LARGE = '{lanes: 2, branches: 12};

  localparam kcf_dpd_cfg_t KCF_DPD_CFG_SMALL = '{lanes: 1, branches: 8};

`ifdef KCF_DPD_BUILD_SMALL
  localparam kcf_dpd_cfg_t KCF_DPD_CFG = KCF_DPD_CFG_SMALL;
`else
  localparam kcf_dpd_cfg_t KCF_DPD_CFG = KCF_DPD_CFG_LARGE;
`endif

  // ---------------------------------------------------------------------------
  // Numeric formats
  // ---------------------------------------------------------------------------

  localparam int unsigned SAMPLE_W = 16;  // Q1.15 per component
  localparam int unsigned LANE_W = 2 * SAMPLE_W;
  localparam int unsigned USER_W = 1;  // window marker
  localparam int unsigned POWER_W = 32;  // I^2 + Q^2, LSB 2^-30
  localparam int unsigned AMP_W = 16;  // amplitude, LSB 2^-16, saturated
  localparam int unsigned AMPX_W = 17;  // amplitude, 0 to 65536 inclusive
  localparam int unsigned INDEX_W = 7;  // table index, 0 to 64
  localparam int unsigned FRAC_W = 10;  // interpolation fraction, LSB 2^-10
  localparam int unsigned ENTRIES = 65;
  localparam int unsigned ENTRY_IDX_W = 7;
  localparam int unsigned COEF_W = 18;  // Q2.16 table entry component
  localparam int unsigned DIFF_W = COEF_W + 1;
  localparam int unsigned DELAY_W = 3;  // data and envelope delay, samples
  localparam int unsigned MAX_DELAY = 7;
  localparam int unsigned PROD_W = SAMPLE_W + COEF_W + 1;  // Q4.31 product sum
  localparam int unsigned ACC_W = PROD_W + 4;  // Q8.31 branch sum
  localparam int unsigned OUT_SHIFT = 16;  // Q.31 to Q1.15

  // Observation and alignment
  localparam int unsigned CAP_SAMPLES = 4096;
  localparam int unsigned CAP_ADDR_W = 12;  // sample index in a capture
  localparam int unsigned IDELAY_W = 10;  // integer delay, 0 to 1023 samples
  localparam int unsigned FDELAY_W = 6;  // fractional delay, 1/64 sample
  localparam int unsigned PHASES = 64;
  localparam int unsigned FRAC_TAPS = 8;  // fractional filter taps per phase
  localparam int unsigned GAIN_W = 18;  // Q2.16 observation gain component
  localparam int unsigned TRIG_W = 2;  // trigger source
  localparam int unsigned LAG_W = 11;  // signed residual lag, samples
  localparam int unsigned LAG_COUNT_W = 10;  // lags per search, 3 to 512
  localparam int unsigned LAGS_MAX = 512;
  localparam int unsigned SEGMENT = 1024;  // samples of the lag search
  localparam int unsigned METRIC_W = 16;  // normalized peak metric, Q0.16
  localparam int unsigned COUNT_W = 32;  // statistics counters, saturating

  // APB
  localparam int unsigned PADDR_W = 16;
  localparam int unsigned PDATA_W = 32;

  // Trigger sources
  localparam logic [TRIG_W-1:0] TRIG_SOFTWARE = 2'd0;
  localparam logic [TRIG_W-1:0] TRIG_EXTERNAL = 2'd1;
  localparam logic [TRIG_W-1:0] TRIG_MARKER = 2'd2;
  localparam logic [TRIG_W-1:0] TRIG_LEVEL = 2'd3;

  // ---------------------------------------------------------------------------
  // Pipeline budget, in steps
  // ---------------------------------------------------------------------------

  // Stage 0 is the register that takes a beat from the input slice. The
  // envelope tap, where a beat takes its bank and bypass tags, is stage
  // ENV_LAT, the interpolated table value of a beat is at stage
  // ENV_LAT + LUT_LAT, and the output sample at stage DPD_LAT - 1.
  localparam int unsigned ENV_LAT = 11;
  localparam int unsigned LUT_LAT = 4;
  localparam int unsigned ACT_LAT = 8;
  localparam int unsigned DPD_LAT = 1 + ENV_LAT + LUT_LAT + ACT_LAT;

  // Steps after a swap until no beat tagged with the old bank remains
  localparam int unsigned PEND_STEPS = DPD_LAT - ENV_LAT;

  // ---------------------------------------------------------------------------
  // Sample path types
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] q;
    logic signed [SAMPLE_W-1:0] i;
  } kcf_dpd_iq_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] q;
    logic signed [COEF_W-1:0] i;
  } kcf_dpd_coef_t;

  typedef kcf_dpd_iq_t [KCF_DPD_CFG.lanes-1:0] kcf_dpd_beat_t;

  // Table position of one sample's envelope
  typedef struct packed {
    logic [INDEX_W-1:0] index;
    logic [FRAC_W-1:0]  frac;
  } kcf_dpd_pos_t;

  // Banked settings of one branch
  typedef struct packed {
    logic [DELAY_W-1:0] env_delay;
    logic [DELAY_W-1:0] data_delay;
    logic               enable;
  } kcf_dpd_branch_t;

  typedef kcf_dpd_branch_t [KCF_DPD_CFG.branches-1:0] kcf_dpd_settings_t;

  // Tags a beat takes at the envelope tap
  typedef struct packed {
    logic bank;
    logic bypass;
  } kcf_dpd_tag_t;

  // kcf_dpd_env to kcf_dpd_lut, stage ENV_LAT
  typedef struct packed {
    kcf_dpd_tag_t                                                   tag;
    kcf_dpd_pos_t [KCF_DPD_CFG.branches-1:0][KCF_DPD_CFG.lanes-1:0] pos;
  } kcf_dpd_env_t;

  // kcf_dpd_lut to kcf_dpd_act, stage ENV_LAT + LUT_LAT
  typedef struct packed {
    kcf_dpd_tag_t                                                    tag;
    kcf_dpd_settings_t                                               settings;
    kcf_dpd_coef_t [KCF_DPD_CFG.branches-1:0][KCF_DPD_CFG.lanes-1:0] gain;
  } kcf_dpd_lut_out_t;

  // ---------------------------------------------------------------------------
  // Register access to the tables, kcf_dpd_regs to kcf_dpd_lut
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    LUT_TABLE_WRITE,
    LUT_TABLE_READ,
    LUT_SETTING_WRITE,
    LUT_SETTING_READ,
    LUT_SWAP
  } kcf_dpd_lut_op_e;

  localparam int unsigned BRANCH_IDX_W = 4;

  // A request is valid for one cycle, and its response is valid in the next
  // cycle. The requester never issues a request in a response cycle.
  typedef struct packed {
    logic                    valid;
    kcf_dpd_lut_op_e         op;
    logic [BRANCH_IDX_W-1:0] branch;
    logic [ENTRY_IDX_W-1:0]  entry;
    logic                    comp;    // 0 for I, 1 for Q
    logic [PDATA_W-1:0]      wdata;
  } kcf_dpd_lut_req_t;

  typedef struct packed {
    logic               valid;
    logic               refused;
    logic [PDATA_W-1:0] rdata;
  } kcf_dpd_lut_rsp_t;

  typedef struct packed {
    logic active_bank;
    logic pending;
  } kcf_dpd_lut_status_t;

  // ---------------------------------------------------------------------------
  // Capture and alignment settings and results
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic signed [GAIN_W-1:0] q;
    logic signed [GAIN_W-1:0] i;
  } kcf_dpd_gain_t;

  // Settings that kcf_dpd_regs holds and the observation side reads
  typedef struct packed {
    logic                tap;      // 0 actuator input, 1 actuator output
    logic [TRIG_W-1:0]   trigger;
    logic [AMP_W-1:0]    level;
    logic [IDELAY_W-1:0] idelay;
    logic [FDELAY_W-1:0] fdelay;
    kcf_dpd_gain_t       gain;
  } kcf_dpd_cap_cfg_t;

  typedef struct packed {
    logic                    write_back;
    logic signed [LAG_W-1:0] lag_first;
    logic [LAG_COUNT_W-1:0]  lag_count;
    logic [METRIC_W-1:0]     floor;
  } kcf_dpd_align_cfg_t;

  // One-cycle commands from kcf_dpd_regs
  typedef struct packed {
    logic disarm;
    logic arm;
    logic trigger;
    logic align;
  } kcf_dpd_cap_cmd_t;

  typedef struct packed {
    logic armed;
    logic capturing;
    logic valid;
    logic aborted;
    logic done;  // one cycle, capture complete
    logic aborting;  // one cycle, capture aborted
  } kcf_dpd_cap_status_t;

  typedef struct packed {
    logic signed [LAG_W-1:0] lag;
    logic [FDELAY_W-1:0]     frac;
    kcf_dpd_gain_t           gain;
    logic [METRIC_W-1:0]     metric;
    logic                    not_found;
  } kcf_dpd_align_result_t;

  typedef struct packed {
    logic                  busy;
    logic                  done;    // one cycle, result published
    kcf_dpd_align_result_t result;
  } kcf_dpd_align_status_t;

  // Composed settings of a found alignment, one cycle
  typedef struct packed {
    logic                valid;
    logic [IDELAY_W-1:0] idelay;
    logic [FDELAY_W-1:0] fdelay;
    kcf_dpd_gain_t       gain;
  } kcf_dpd_write_back_t;

  // Capture RAM read, one beat of each stream, RD_LAT cycles after the request
  localparam int unsigned CAP_BEAT_ADDR_W = CAP_ADDR_W - $clog2(KCF_DPD_CFG.lanes);
  localparam int unsigned RD_LAT = 2;

  typedef struct packed {
    logic                       valid;
    logic [CAP_BEAT_ADDR_W-1:0] addr;
  } kcf_dpd_cap_rd_req_t;

  typedef struct packed {
    logic          valid;
    kcf_dpd_beat_t tx;
    kcf_dpd_beat_t obs;
  } kcf_dpd_cap_rd_rsp_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
