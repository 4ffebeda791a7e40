// Shared parameters, descriptor and configuration types of the engine.
`ifndef PF_SYMS
`define PF_SYMS 32
`endif
`ifndef PF_CONTEXTS
`define PF_CONTEXTS 8
`endif
`ifndef PF_TAPS
`define PF_TAPS 11
`endif
`ifndef PF_PHASES
`define PF_PHASES 16
`endif

package pf_pkg;

  // BUILD PARAMETERS
  localparam int unsigned P = `PF_SYMS;  // symbols per polarization per block
  localparam int unsigned CONTEXTS = `PF_CONTEXTS;
  localparam int unsigned TAPS = `PF_TAPS;  // T/2-spaced, odd
  localparam int unsigned PHASES = `PF_PHASES;  // test phases, power of two

  localparam int unsigned EGRESS_DEPTH = 4;  // blocks per context
  localparam int unsigned INGRESS_DEPTH = 4;  // blocks per context
  localparam int unsigned PENDING = 8;  // tap updates in flight per context
  localparam int unsigned UPDATE_PERIODS = 6;  // M in D = M*groups, 8-cycle periods
  localparam int unsigned ADAPT_SYMS = 4;  // S, adapted symbols per polarization per block
  localparam int unsigned SUB_SYMS = 8;  // BPS sub-block
  localparam logic [3:0] FORMATS_BUILT = 4'b1111;  // bit per pf_format_e value

  // DERIVED SIZES
  localparam int unsigned POLS = 2;
  localparam int unsigned SAMPLES = 2 * P;  // T/2 samples per polarization per block
  localparam int unsigned CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam int unsigned CENTER_TAP = (TAPS - 1) / 2;
  localparam int unsigned TAIL = TAPS - 1;  // samples carried to the next block
  localparam int unsigned TAP_OFFSET = CENTER_TAP % 2;  // first sample of symbol 0's window
  localparam int unsigned SUBS = (P >= SUB_SYMS) ? P / SUB_SYMS : 1;
  localparam int unsigned SUB_LEN = P / SUBS;
  localparam int unsigned ADAPT_STRIDE = P / ADAPT_SYMS;

  // CALENDAR
  localparam int unsigned ROUND_SLOTS = 32;
  localparam int unsigned GROUPS = 8;
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned SHARE_W = 4;  // groups held, 0 to 8
  localparam int unsigned COMMIT_SAMPLE_SLOT = 24;

  // NUMBER FORMATS
  localparam int unsigned SAMPLE_W = 8;
  localparam int unsigned SYM_W = 12;  // FFE output and every later symbol
  localparam int unsigned TAP_W = 12;  // tap bits seen by the multipliers
  localparam int unsigned TAP_GUARD = 10;
  localparam int unsigned TAP_STORE_W = TAP_W + TAP_GUARD;
  localparam int unsigned TAP_ONE_SHIFT = 10;  // 1.0 at multiplier level is 2**10
  localparam int unsigned FFE_ACC_W = 28;
  localparam int unsigned FFE_SHIFT = 8;
  localparam int unsigned ERR_W = 12;  // decision-directed error
  localparam int unsigned CMA_ERR_W = 16;  // CMA and radius-directed error
  localparam int unsigned GRAD_W = 34;
  localparam int unsigned CMA_MAG_SHIFT = 8;
  localparam int unsigned CMA_ERR_SHIFT = 6;
  localparam int unsigned PHASE_W = 16;  // carrier phase in turns
  localparam int unsigned LUT_W = 10;  // phasor table index bits
  localparam int unsigned TRIG_W = 12;  // phasor component, 1.0 = 1024
  localparam int unsigned TRIG_SHIFT = 10;
  localparam int unsigned FOE_V_SHIFT = 6;
  localparam int unsigned FOE_SQ_SHIFT = 9;
  localparam int unsigned FOE_STAT_W = 20;
  localparam int unsigned FOE_AVG_W = 34;  // average with foe_alpha fraction bits
  localparam int unsigned CORDIC_ITERS = 14;
  localparam int unsigned CORDIC_W = 23;
  localparam int unsigned BPS_DIST_SHIFT = 3;
  localparam int unsigned BPS_DIST_CAP = 31;
  localparam int unsigned BPS_SUM_W = 16;
  localparam int unsigned BPS_TIE_SHIFT = 1;  // partner margin, a window's best value shifted right
  localparam int unsigned BPS_TWIN_NEAR = 13 * PHASES / 64;  // test phases to the nearer twin
  localparam int unsigned BPS_TWIN_STEP = 13 * PHASES / 128 + 1;  // least step towards the image
  localparam int unsigned BPS_TWIN_INNER = 6;  // most inner decisions of a one-pair window
  localparam int unsigned BPS_INNER_W = $clog2(SUB_LEN + 1);
  localparam int unsigned UNWRAP_W = $clog2(4 * PHASES);
  localparam int unsigned LLR_W = 5;
  localparam int unsigned LLR_SHIFT = 8;
  localparam int unsigned LLR_FIELDS = 8 * P;

  // PILOTS
  localparam int unsigned PERIOD_W = 9;
  localparam int unsigned PERIOD_MIN = 40;
  localparam int unsigned PERIOD_MAX = 256;
  localparam int unsigned SCORE_W = 4;
  localparam int unsigned LOCK_HITS = 8;
  localparam int unsigned LOSS_FRAMES = 4;

  // STREAM FIELDS
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned IN_DATA_W = POLS * SAMPLES * 2 * SAMPLE_W;
  localparam int unsigned OUT_DATA_W = LLR_FIELDS * LLR_W;
  localparam int unsigned LLR_COUNT_W = $clog2(LLR_FIELDS + 1);
  localparam int unsigned TUSER_W = LLR_COUNT_W + SEQ_W + EPOCH_W + 2;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned COUNT_W = 16;

  // ADAPTATION FIELDS
  localparam int unsigned UPD_LOG2_W = 3;
  localparam int unsigned UPD_LOG2_MAX = 6;
  localparam int unsigned MU_W = 5;
  localparam int unsigned CMA_PERIODS_W = 12;
  localparam int unsigned RADIUS_W = 16;
  localparam int unsigned LEVEL_W = 11;
  localparam int unsigned ALPHA_W = 4;
  localparam int unsigned SCALE_W = 8;
  localparam int unsigned DELAY_W = 7;  // update delay D in blocks, at most 8*UPDATE_PERIODS

  typedef enum logic [1:0] {
    FMT_BPSK  = 2'd0,
    FMT_QPSK  = 2'd1,
    FMT_8QAM  = 2'd2,
    FMT_16QAM = 2'd3
  } pf_format_e;

  typedef enum logic [1:0] {
    LOCK_HUNT   = 2'd0,
    LOCK_VERIFY = 2'd1,
    LOCK_LOCKED = 2'd2
  } pf_lock_e;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [SYM_W-1:0] sym_t;

  typedef struct packed {
    sym_t im;
    sym_t re;
  } cplx_t;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } csample_t;

  typedef struct packed {
    logic signed [TAP_STORE_W-1:0] im;
    logic signed [TAP_STORE_W-1:0] re;
  } ctap_t;

  typedef struct packed {
    logic signed [GRAD_W-1:0] im;
    logic signed [GRAD_W-1:0] re;
  } cgrad_t;

  typedef struct packed {
    logic signed [CMA_ERR_W-1:0] im;
    logic signed [CMA_ERR_W-1:0] re;
  } cerr_t;  // CMA and radius-directed error

  // BLOCK DATA
  typedef csample_t [SAMPLES-1:0] pol_samples_t;
  typedef pol_samples_t [POLS-1:0] in_block_t;  // TDATA layout
  typedef csample_t [SAMPLES+TAIL-1:0] pol_ext_t;
  typedef pol_ext_t [POLS-1:0] ext_block_t;  // tail then block
  typedef csample_t [TAIL-1:0] pol_tail_t;
  typedef pol_tail_t [POLS-1:0] tail_t;
  typedef cplx_t [P-1:0] pol_syms_t;
  typedef pol_syms_t [POLS-1:0] sym_block_t;

  typedef struct packed {
    logic signed [TAP_W-1:0] im;
    logic signed [TAP_W-1:0] re;
  } mtap_t;
  typedef mtap_t [TAPS-1:0] filt_taps_t;
  typedef filt_taps_t [POLS-1:0][POLS-1:0] taps_t;  // [output][input]
  typedef ctap_t [TAPS-1:0] filt_store_t;
  typedef filt_store_t [POLS-1:0][POLS-1:0] tap_store_t;  // [output][input]

  typedef logic [PHASE_W-1:0] phase_t;
  typedef phase_t [P-1:0] lane_phase_t;

  localparam int unsigned DEC_W = LEVEL_W + 3;  // decisions reach 3L
  typedef struct packed {
    logic signed [DEC_W-1:0] im;
    logic signed [DEC_W-1:0] re;
  } cdec_t;

  // Adapted lanes as seen after the phase search
  typedef struct packed {
    cplx_t [POLS-1:0][ADAPT_SYMS-1:0]  sym;
    cdec_t [POLS-1:0][ADAPT_SYMS-1:0]  dec;
    phase_t [POLS-1:0][ADAPT_SYMS-1:0] theta;
  } pf_dd_feed_t;

  // Pilot state that a block leaves behind, carried by its tap update
  typedef struct packed {
    logic locked;
    logic [PERIOD_W-1:0] qp;
  } pf_frame_t;

  // Record of a period end from the adaptation engine to the context store
  typedef struct packed {
    phase_t freq;  // frequency estimate after the block, turns per symbol
    pf_frame_t frame;
    logic valid;
    logic [CTX_W-1:0] ctx;
    logic [GEN_W-1:0] gen;
    logic [SEQ_W-1:0] target;
    tap_store_t delta;
  } pf_update_t;

  // FREQUENCY ESTIMATOR
  localparam int unsigned FOE_BOUND_W = 2 * LEVEL_W + 4;  // 14 L^2, unsigned
  typedef logic signed [SYM_W:0] foe_pair_t;
  typedef struct packed {
    cplx_t     value;
    foe_pair_t sum;    // re + im
    foe_pair_t diff;   // re - im
  } foe_factor_t;
  typedef foe_factor_t [POLS-1:0][P-1:0] foe_factor_block_t;
  typedef struct packed {
    sym_t      re;
    foe_pair_t sum;
    foe_pair_t diff;
  } foe_earlier_t;
  typedef logic [POLS-1:0][P:0] foe_ring_block_t;  // inner or outer DP-16-QAM ring, entry 0 earlier
  typedef logic signed [CORDIC_W-1:0] cordic_t;

  // PHASE SEARCH
  // DP-8-QAM outer pairs among a window's decisions at one test phase
  typedef struct packed {
    logic pair_b;  // (3L, -L) or (-3L, L)
    logic pair_a;  // (3L, L) or (-3L, -L)
  } bps_pairs_t;

  // PIPELINE TIMING
  // Cycle budget of each unit, from its input descriptor to its output.
  // The issue cycle t0 is when pf_sched presents the descriptor.
  localparam int unsigned LAT_INGRESS = 2;  // pop request to block data
  localparam int unsigned LAT_STORE = 4;  // issue to FFE input
  localparam int unsigned LAT_FFE = 6;
  localparam int unsigned LAT_FOE = 6;
  localparam int unsigned LAT_BPS = 16;
  localparam int unsigned LAT_PILOT = 4;
  localparam int unsigned LAT_DEMAP = 5;
  localparam int unsigned AT_FFE = LAT_STORE;
  localparam int unsigned AT_FOE = AT_FFE + LAT_FFE;
  localparam int unsigned AT_BPS = AT_FOE + LAT_FOE;
  localparam int unsigned AT_PILOT = AT_BPS + LAT_BPS;
  localparam int unsigned AT_DEMAP = AT_PILOT + LAT_PILOT;
  localparam int unsigned AT_EGRESS = AT_DEMAP + LAT_DEMAP;  // queue write cycle
  localparam int unsigned EGRESS_OWN_DELAY = AT_EGRESS + 1;  // L
  localparam int unsigned AT_RECORD = AT_PILOT + LAT_PILOT;  // pilot state and estimate at pf_adapt
  localparam int unsigned LAT_FOE_EST = AT_RECORD - AT_FOE;  // FFE output to frequency estimate
  localparam int unsigned UPDATE_DEADLINE = 8 * UPDATE_PERIODS;  // latest record write after t0
  localparam int unsigned ROTATE_LAT = 4;  // pf_rotate

  // Active configuration of one context, snapshot carried by every block
  typedef struct packed {
    pf_format_e format;
    logic [SHARE_W-1:0] groups;
    logic [PERIOD_W-1:0] pilot_period;
    logic llr_width4;
    logic [SCALE_W-1:0] llr_scale;
    logic [UPD_LOG2_W-1:0] upd_log2;
    logic [MU_W-1:0] mu_cma;
    logic mu_cma_half;  // step 1.5 * 2^-mu_cma
    logic [MU_W-1:0] mu_dd;
    logic mu_dd_half;
    logic adapt_en;
    logic rde;  // radius-directed after CMA, else decision-directed
    logic [CMA_PERIODS_W-1:0] cma_periods;
    logic [RADIUS_W-1:0] cma_radius;
    logic [LEVEL_W-1:0] sym_level;
    logic [ALPHA_W-1:0] foe_alpha;
    logic foe_en;
    logic [DELAY_W-1:0] delay;  // D = UPDATE_PERIODS * groups
  } pf_cfg_t;

  typedef struct packed {
    logic valid;
    logic [CTX_W-1:0] ctx;
    logic [SEQ_W-1:0] seq;
    logic [EPOCH_W-1:0] epoch;
    logic [GEN_W-1:0] gen;
    logic restart;
    pf_frame_t frame;  // from the last applied record, set by the context store
    phase_t freq;  // applied frequency from the last applied record, set by the context store
    logic [PERIOD_W-1:0] frame_pos;  // symbols since restart mod pilot_period, set by the store
    pf_cfg_t cfg;
  } pf_desc_t;

  // Commit and soft reset requests from the register bank
  typedef struct packed {
    logic commit;
    logic soft_reset;
    pf_cfg_t shadow;
  } pf_ctx_req_t;

  // Per-context events for the status block, counts where several can meet
  typedef struct packed {
    logic [2:0] ingress_drop;
    logic underrun;
    logic egress_overflow;
    logic commit_reject;
    logic lock_acquired;
    logic lock_lost;
    logic slip;
    logic [1:0] reset_drop;
    logic transfer;
  } pf_ctx_event_t;

  typedef struct packed {
    logic commit_pending;
    logic reset_pending;
    logic draining;
    logic locked;
    logic swapped;
    logic dd_mode;
    logic [EPOCH_W-1:0] epoch;
    logic [GEN_W-1:0] gen;
  } pf_ctx_live_t;

  localparam pf_cfg_t CFG_RESET = '{
      format: FMT_QPSK,
      groups: '0,
      pilot_period: '0,
      llr_width4: 1'b0,
      llr_scale: SCALE_W'(16),
      upd_log2: UPD_LOG2_W'(4),
      mu_cma: MU_W'(4),
      mu_cma_half: 1'b0,
      mu_dd: MU_W'(3),
      mu_dd_half: 1'b0,
      adapt_en: 1'b1,
      rde: 1'b0,
      cma_periods: CMA_PERIODS_W'(64),
      cma_radius: RADIUS_W'(128),
      sym_level: LEVEL_W'(128),
      foe_alpha: ALPHA_W'(8),
      foe_en: 1'b1,
      delay: '0
  };

  // ARITHMETIC HELPERS
  function automatic int unsigned update_delay(input logic [SHARE_W-1:0] groups);
    return UPDATE_PERIODS * int'(groups);
  endfunction

endpackage
