package pf_tb_pkg;

  // WIDEST BUILD
  // The model functions take the widest block, so one import serves every build.
  localparam int unsigned MAX_IN_W = 64 * 32;
  localparam int unsigned MAX_OUT_W = 40 * 32;

  import "DPI-C" function void pf_model_setup(input int syms, input int taps, input int phases);
  import "DPI-C" function int pf_model_next_seq(input int ctx);
  import "DPI-C" function int pf_model_block(input int ctx, input int restart, input int seq,
                                             input int cfg0, input int cfg1, input int cfg2,
                                             input int cfg3, input bit [MAX_IN_W-1:0] tdata,
                                             output bit [MAX_OUT_W-1:0] llr, output int count);
  import "DPI-C" function int pf_model_probe(input int ctx, input int item);
  import "DPI-C" function int pf_model_delay(input int groups);
  import "DPI-C" function int pf_model_update_legal(input int groups, input int upd_log2);

  // GLOBAL REGISTERS
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD0 = 12'h004;
  localparam logic [11:0] REG_BUILD1 = 12'h008;
  localparam logic [11:0] REG_LATENCY = 12'h00C;
  localparam logic [11:0] REG_ROUND = 12'h010;
  localparam logic [11:0] REG_GROUP_OWNER = 12'h014;
  localparam logic [11:0] REG_GROUP_STATE = 12'h018;
  localparam logic [11:0] REG_GLOBAL_STATUS = 12'h01C;
  localparam logic [11:0] REG_GLOBAL_IRQ_MASK = 12'h020;
  localparam logic [11:0] REG_IRQ_PENDING = 12'h024;
  localparam logic [11:0] REG_BAD_TDEST_COUNT = 12'h028;

  // CONTEXT REGISTERS
  localparam logic [11:0] CTX_BASE = 12'h100;
  localparam logic [11:0] CTX_STRIDE = 12'h080;
  localparam logic [11:0] OFS_CFG0 = 12'h00;
  localparam logic [11:0] OFS_CONTROL = 12'h10;
  localparam logic [11:0] OFS_STATUS = 12'h14;
  localparam logic [11:0] OFS_IRQ_MASK = 12'h18;
  localparam logic [11:0] OFS_LIVE = 12'h1C;
  localparam logic [11:0] OFS_ACT_CFG0 = 12'h20;
  localparam logic [11:0] OFS_CNT_DROP = 12'h30;
  localparam logic [11:0] OFS_CNT_UNDERRUN = 12'h34;
  localparam logic [11:0] OFS_CNT_OVERFLOW = 12'h38;
  localparam logic [11:0] OFS_CNT_SLIP = 12'h3C;
  localparam logic [11:0] OFS_CNT_LOSS = 12'h40;
  localparam logic [11:0] OFS_CNT_RESET_DROP = 12'h44;
  localparam logic [11:0] OFS_CNT_BLOCKS = 12'h48;

  localparam logic [31:0] ID_VALUE = 32'h5046_0001;

  function automatic logic [31:0] cfg_reset(int index);
    case (index)
      0: return 32'h1000_0001;
      1: return 32'h0040_8C44;
      2: return 32'h0080_0080;
      default: return 32'h0000_0018;
    endcase
  endfunction

  function automatic logic [11:0] ctx_addr(int ctx, logic [11:0] offset);
    return CTX_BASE + CTX_STRIDE * 12'(ctx) + offset;
  endfunction

  // CONFIGURATION WORDS
  typedef struct {
    int format;
    int groups;
    int pilot_period;
    int llr_width4;
    int llr_scale;
    int upd_log2;
    int mu_cma;
    int mu_cma_half;  // step 1.5 * 2^-mu_cma
    int mu_dd;
    int mu_dd_half;
    int adapt_en;
    int rde;
    int cma_periods;
    int cma_radius;
    int sym_level;
    int foe_alpha;
    int foe_en;
  } cfg_t;

  function automatic cfg_t cfg_default();
    cfg_t c;
    c.format = 1;
    c.groups = 0;
    c.pilot_period = 0;
    c.llr_width4 = 0;
    c.llr_scale = 16;
    c.upd_log2 = 4;
    c.mu_cma = 4;
    c.mu_cma_half = 0;
    c.mu_dd = 3;
    c.mu_dd_half = 0;
    c.adapt_en = 1;
    c.rde = 0;
    c.cma_periods = 64;
    c.cma_radius = 128;
    c.sym_level = 128;
    c.foe_alpha = 8;
    c.foe_en = 1;
    return c;
  endfunction

  function automatic logic [31:0] cfg_word(cfg_t c, int index);
    case (index)
      0: return 32'(c.format & 3) | 32'(c.groups & 15) << 4 | 32'(c.pilot_period & 511) << 8 |
                32'(c.llr_width4 & 1) << 20 | 32'(c.llr_scale & 255) << 24;
      1: return 32'(c.upd_log2 & 7) | 32'(c.mu_cma_half & 1) << 3 | 32'(c.mu_cma & 31) << 4 |
                32'(c.mu_dd_half & 1) << 9 | 32'(c.mu_dd & 31) << 10 | 32'(c.adapt_en & 1) << 15 |
                32'(c.cma_periods & 4095) << 16 | 32'(c.rde & 1) << 28;
      2: return 32'(c.cma_radius & 16'hFFFF) | 32'(c.sym_level & 11'h7FF) << 16;
      default: return 32'(c.foe_alpha & 15) | 32'(c.foe_en & 1) << 4;
    endcase
  endfunction

  // FORMATS
  localparam int FORMAT_BPSK = 0;
  localparam int FORMAT_QPSK = 1;
  localparam int FORMAT_8QAM = 2;
  localparam int FORMAT_16QAM = 3;

  // DP-QPSK first, so a run shows the built format before the others
  localparam int FORMAT_ORDER[4] = '{FORMAT_QPSK, FORMAT_16QAM, FORMAT_BPSK, FORMAT_8QAM};

  function automatic string format_name(int format);
    case (format)
      FORMAT_BPSK: return "bpsk";
      FORMAT_QPSK: return "qpsk";
      FORMAT_8QAM: return "8qam";
      default: return "16qam";
    endcase
  endfunction

  function automatic int format_bits(int format);
    return format + 1;
  endfunction

  // Radius in the units of the CMA modulus at sym_level 128
  function automatic int format_radius(int format);
    case (format)
      FORMAT_BPSK: return 64;
      FORMAT_QPSK: return 128;
      FORMAT_8QAM: return 555;
      default: return 845;
    endcase
  endfunction

  // Corner point in units of L, real part then imaginary part
  function automatic int corner_re(int format);
    return (format == FORMAT_8QAM || format == FORMAT_16QAM) ? 3 : 1;
  endfunction

  function automatic int corner_im(int format);
    return format == FORMAT_BPSK ? 0 : (format == FORMAT_16QAM ? 3 : 1);
  endfunction

  // Recommended settings of the format, at the source levels of the testbench
  function automatic cfg_t cfg_format(int format, int groups, int pilot_period);
    cfg_t c = cfg_default();
    c.format = format;
    c.groups = groups;
    c.pilot_period = pilot_period;
    c.sym_level = 128;
    c.cma_radius = format_radius(format);
    c.cma_periods = 8;
    c.upd_log2 = 4;
    c.mu_cma = (format == FORMAT_16QAM) ? 8 : (format == FORMAT_8QAM ? 7 : 4);
    c.mu_dd = (format == FORMAT_16QAM) ? 6 : (format == FORMAT_8QAM ? 5 : 3);
    c.foe_alpha = 10;
    return c;
  endfunction

  // A change of format, groups, pilot period or update period starts a new generation
  function automatic bit cfg_restarts(cfg_t a, cfg_t b);
    return a.format != b.format || a.groups != b.groups || a.pilot_period != b.pilot_period ||
           a.upd_log2 != b.upd_log2 || a.foe_alpha != b.foe_alpha || a.sym_level != b.sym_level;
  endfunction

  // SAMPLE SOURCE
  function automatic int unsigned xorshift(inout int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

endpackage
