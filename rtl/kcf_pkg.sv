// =============================================================================
// kcf_pkg.sv
// Build configuration, numeric formats and transfer types
// =============================================================================

package kcf_pkg;

  // ---------------------------------------------------------------------------
  // Build configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    int unsigned lanes;
    int unsigned carriers;
    int unsigned iterations;
    int unsigned generators;
    int unsigned pulse_beats;
    int unsigned slots;
  } kcf_cfg_t;

  // Each build elaborates only one of the two configurations
  /* verilator lint_off UNUSEDPARAM */
  localparam kcf_cfg_t KCF_CFG_LARGE = '{
      lanes: 2,
      carriers: 8,
      iterations: 3,
      generators: 8,
      pulse_beats: 128,
      slots: 16
  };

  localparam kcf_cfg_t KCF_CFG_SMALL = '{
      lanes: 1,
      carriers: 4,
      iterations: 2,
      generators: 6,
      pulse_beats: 255,
      slots: 8
  };

`ifdef KCF_BUILD_SMALL
  localparam kcf_cfg_t KCF_CFG = KCF_CFG_SMALL;
`else
  localparam kcf_cfg_t KCF_CFG = KCF_CFG_LARGE;
`endif
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Numeric formats
  // ---------------------------------------------------------------------------

  localparam int unsigned SAMPLE_W = 16;  // Q1.15 per component
  localparam int unsigned LANE_W = 2 * SAMPLE_W;
  localparam int unsigned DET_W = 18;  // Q3.15 detection sample
  localparam int unsigned EDET_W = 22;  // detection power, LSB 2^-16
  localparam int unsigned THR_W = 16;  // Q0.16 threshold
  localparam int unsigned GUARD_W = 7;  // 4 to 64 detection samples
  localparam int unsigned CORR_W = 19;  // Q3.16 correction component
  localparam int unsigned COEF_W = 16;  // Q2.14 pulse coefficient
  localparam int unsigned PROTO_W = 16;  // Q1.15 prototype coefficient
  localparam int unsigned WEIGHT_W = 18;  // Q1.17 linear weight
  localparam int unsigned LOGW_W = 16;  // Q5.11 log2 weight
  localparam int unsigned OFFSET_W = 32;  // carrier offset, Fs/2^32
  localparam int unsigned PWR_W = 32;  // carrier power, LSB 2^-30
  localparam int unsigned BUDGET_W = 16;  // EVM fraction, LSB 2^-16
  localparam int unsigned EVM_W = 16;  // Q8.8 log2 of EVM squared
  localparam int unsigned ENERGY_W = 24;  // prototype energy, LSB 2^-16
  localparam int unsigned GEN_SUM_W = 23;  // generator output, LSB 2^-17
  localparam int unsigned PSUM_W = 26;  // pulse sum per lane, LSB 2^-17
  localparam int unsigned INJECT_W = 34;  // beat energy |x - y|^2, LSB 2^-30
  localparam int unsigned LEVEL_W = 16;  // Q1.15 cancellation level

  localparam int unsigned GUARD_MIN = 4;
  localparam int unsigned GUARD_MAX = 64;
  localparam int unsigned NEAR_GUARD = 4;  // positions a peak must dominate
  localparam int unsigned START_GUARD = 4;  // positions after the last start
  localparam int unsigned GEN_RESERVE = 3;  // generators kept for primary peaks
  localparam int unsigned PULSE_ADDR_W = 8;  // 256 words per pulse memory
  localparam int unsigned PROTO_WORDS = 128;  // words per prototype slot
  localparam int unsigned WINDOW_MIN = 8192;  // beats

  // ---------------------------------------------------------------------------
  // Index widths
  // ---------------------------------------------------------------------------

  localparam int unsigned POS_W = 2;  // detection position in a beat
  localparam int unsigned GEN_IDX_W = 3;
  localparam int unsigned CARRIER_IDX_W = 3;
  localparam int unsigned SLOT_IDX_W = 4;

  // ---------------------------------------------------------------------------
  // Fixed unit latencies, in pipeline beats
  // ---------------------------------------------------------------------------

  // The latency functions take the configuration and read only some fields
  /* verilator lint_off UNUSEDSIGNAL */
  // Look-ahead of the guard test, in beats, for the largest guard
  function automatic int unsigned lookahead_beats(kcf_cfg_t cfg);
    return GUARD_MAX / (2 * cfg.lanes) + 1;
  endfunction

  // Input beat to the peak outputs of kcf_detect
  function automatic int unsigned detect_lat(kcf_cfg_t cfg);
    return 24 + lookahead_beats(cfg);
  endfunction

  localparam int unsigned ALLOC_LAT = 4;  // peaks in to start request out
  localparam int unsigned EXCESS_LAT = 40;  // start request in to start out
  localparam int unsigned CPG_LAT = 8;  // start in to first pulse beat out
  localparam int unsigned CANCEL_LAT = 3;  // aligned beat in to beat out

  // Beats between a pulse's first output beat and the beat of its peak
  function automatic int unsigned pulse_pre_beats(kcf_cfg_t cfg);
    return (cfg.lanes == 2) ? 64 : 127;
  endfunction

  // A generator can take a new start this many beats after its last assignment
  function automatic int unsigned gen_busy_beats(kcf_cfg_t cfg);
    return cfg.pulse_beats + cfg.lanes - 1;
  endfunction

  // A reservation holds its bank this many beats after assignment
  function automatic int unsigned bank_hold_beats(kcf_cfg_t cfg);
    return EXCESS_LAT + CPG_LAT + gen_busy_beats(cfg) + 2;
  endfunction

  // Delay from the iteration input to the subtraction point
  function automatic int unsigned cancel_delay(kcf_cfg_t cfg);
    return detect_lat(cfg) + ALLOC_LAT + EXCESS_LAT + CPG_LAT + pulse_pre_beats(cfg);
  endfunction

  function automatic int unsigned iteration_lat(kcf_cfg_t cfg);
    return cancel_delay(cfg) + CANCEL_LAT;
  endfunction

  // Slices at both ends plus the iterations
  function automatic int unsigned block_lat(kcf_cfg_t cfg);
    return cfg.iterations * iteration_lat(cfg);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Window context, fixed when the window's first beat is accepted
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic               enable;
    logic [THR_W-1:0]   threshold;
    logic [GUARD_W-1:0] guard;
    logic               bank;
    logic               bank_valid;
  } kcf_winctx_t;

  // Cancellation level of every iteration, kept beside the window context
  typedef logic [KCF_CFG.iterations-1:0][LEVEL_W-1:0] kcf_levels_t;

  // ---------------------------------------------------------------------------
  // Sample path transfers
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic signed [DET_W-1:0] i;
    logic signed [DET_W-1:0] q;
  } kcf_det_iq_t;

  // Qualified peak, kcf_detect to kcf_alloc
  typedef struct packed {
    logic             valid;
    logic             win;
    logic [POS_W-1:0] pos;
    logic             guarded;
    kcf_det_iq_t      prev;
    kcf_det_iq_t      center;
    kcf_det_iq_t      next;
  } kcf_peak_t;

  // Accepted peak with its generator, kcf_alloc to kcf_excess
  typedef struct packed {
    logic                 valid;
    logic                 win;
    logic [POS_W-1:0]     pos;
    logic [GEN_IDX_W-1:0] gen;
    logic                 bank;
    logic [THR_W-1:0]     threshold;
    logic [LEVEL_W-1:0]   level;
    kcf_det_iq_t          prev;
    kcf_det_iq_t          center;
    kcf_det_iq_t          next;
  } kcf_excess_req_t;

  // Generator start, kcf_excess to kcf_cpg
  typedef struct packed {
    logic                     valid;
    logic                     win;
    logic [POS_W-1:0]         pos;
    logic [GEN_IDX_W-1:0]     gen;
    logic                     bank;
    logic signed [CORR_W-1:0] c_i;
    logic signed [CORR_W-1:0] c_q;
  } kcf_start_t;

  // Energy taken out of one output beat, kcf_fair_tap to kcf_fair
  typedef struct packed {
    logic                start;
    logic [INJECT_W-1:0] energy;
  } kcf_inject_t;

  // ---------------------------------------------------------------------------
  // Band estimate of the injected noise
  // ---------------------------------------------------------------------------

  localparam int unsigned INJ_DIFF_W = SAMPLE_W + 1;  // input minus output, LSB 2^-15
  localparam int unsigned WIDTH_W = 16;  // slot width, Fs/2^16
  localparam int unsigned BAND_W = 18;  // signed band edge, Fs/2^16
  localparam int unsigned BAND_SUM_W = 52;  // band power sum, LSB 2^-34

  // Differences of one pushed output beat, kcf_fair_tap to kcf_fair_band
  typedef struct packed {
    logic                                          push;
    logic                                          start;
    logic                                          win;
    logic [KCF_CFG.lanes-1:0][1:0][INJ_DIFF_W-1:0] d;
  } kcf_band_diff_t;

  // Band of one carrier, half open [low, high)
  typedef struct packed {
    logic                     enable;
    logic signed [BAND_W-1:0] low;
    logic signed [BAND_W-1:0] high;
  } kcf_band_t;

  typedef kcf_band_t [KCF_CFG.carriers-1:0] kcf_bands_t;

  // Sums of one window, kcf_fair_band to kcf_fair. The values hold from the
  // done pulse until the next one.
  typedef struct packed {
    logic                                        done;
    logic                                        win;
    logic [BAND_SUM_W-1:0]                       total;
    logic [KCF_CFG.carriers-1:0][BAND_SUM_W-1:0] band;
    logic [KCF_CFG.carriers-1:0]                 empty;
  } kcf_band_sums_t;

  // Peak events per beat, kcf_alloc to kcf_regs
  typedef struct packed {
    logic       win;
    logic [1:0] merged;
    logic       accepted;
    logic       dropped;
  } kcf_peak_evt_t;

  // Residual overs per beat, last kcf_cancel to kcf_regs
  typedef struct packed {
    logic       win;
    logic [1:0] overs;
  } kcf_over_evt_t;

  // ---------------------------------------------------------------------------
  // Pulse memory writes, kcf_synth to every kcf_cpg
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                     valid;
    logic                     bank;
    logic                     odd;
    logic [PULSE_ADDR_W-1:0]  addr;
    logic signed [COEF_W-1:0] p_i;
    logic signed [COEF_W-1:0] p_q;
  } kcf_pulse_wr_t;

  // ---------------------------------------------------------------------------
  // Control path
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic               enable;
    logic [THR_W-1:0]   threshold;
    logic [GUARD_W-1:0] guard;
  } kcf_dpctl_t;

  typedef struct packed {
    logic                  enable;
    logic [SLOT_IDX_W-1:0] slot;
    logic [BUDGET_W-1:0]   budget;
    logic [OFFSET_W-1:0]   offset;
  } kcf_carrier_t;

  typedef struct packed {
    logic [LOGW_W-1:0] floor_lw;
    logic [LOGW_W-1:0] ceiling_lw;
    logic [15:0]       step;
  } kcf_fairctl_t;

  // Prototype memory access from APB, kcf_regs to kcf_synth
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [SLOT_IDX_W-1:0] slot;
    logic [6:0]            word;
    logic [31:0]           wdata;
  } kcf_proto_req_t;

  typedef struct packed {
    logic        ready;
    logic [31:0] rdata;
  } kcf_proto_rsp_t;

  // Carrier power report beat
  typedef struct packed {
    logic                     last;
    logic [CARRIER_IDX_W-1:0] carrier;
    logic [PWR_W-1:0]         power;
  } kcf_pwr_t;
endpackage
