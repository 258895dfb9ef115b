// Narmada-DBF shared formats and constants
package ndb_pkg;

  // Array sizes (defaults of ndb_top)
  localparam int unsigned NumElemDefault = 16;
  localparam int unsigned NumBeamDefault = 4;
  localparam int unsigned MaxElem = 16;
  localparam int unsigned MaxBeam = 4;

  // Sample formats
  localparam int unsigned RawWidth = 12;
  localparam int unsigned CalWidth = 16;
  localparam int unsigned CoefWidth = 16;
  localparam int unsigned WeightWidth = 16;
  localparam int unsigned BeamWidth = 16;
  localparam int unsigned IndexWidth = 64;
  localparam int unsigned SamplesPerClk = 2;

  // Filters and space-time taps
  localparam int unsigned EqTaps = 8;
  localparam int unsigned EqShift = 11;
  localparam int unsigned EqAccWidth = 32;
  localparam int unsigned StTaps = 4;
  localparam int unsigned CombAccWidth = 40;
  localparam int unsigned BeamShiftWidth = 5;
  localparam int unsigned BeamShiftDefault = 15;

  // Ingest
  localparam int unsigned DeskewDepth = 16;
  localparam int unsigned ReleaseDelayWidth = 4;
  localparam int unsigned FramePeriodWidth = 16;

  // Adaptation formats
  localparam int unsigned AuxWidth = 24;
  localparam int unsigned AuxShift = 15;
  localparam int unsigned WaWidth = 24;
  localparam int unsigned WaFrac = 20;
  localparam int unsigned PowerWidth = 57;
  localparam int unsigned RecipWidth = 24;
  localparam int unsigned PageWords = 64;
  localparam int unsigned PagesPerBeam = 2;

  // Schedule
  localparam int unsigned QueueDepth = 32;

  // Beam output sideband
  localparam int unsigned TuserWidth = 8;

  typedef logic [IndexWidth-1:0] index_t;

  typedef struct packed {
    logic signed [RawWidth-1:0] im;
    logic signed [RawWidth-1:0] re;
  } raw_t;

  typedef struct packed {
    logic signed [CalWidth-1:0] im;
    logic signed [CalWidth-1:0] re;
  } cplx16_t;

  typedef struct packed {
    logic signed [AuxWidth-1:0] im;
    logic signed [AuxWidth-1:0] re;
  } cplx24_t;

  // Engine-control operand carried with its event
  typedef enum logic [1:0] {
    RUN_KEEP = 2'd0,
    RUN_FREEZE = 2'd1,
    RUN_THAW = 2'd2,
    RUN_RSVD = 2'd3
  } run_e;

  typedef struct packed {
    run_e run;
    logic clear_wa;
    logic page;
  } ectl_t;

  // Schedule opcodes
  typedef enum logic [3:0] {
    OP_NOP = 4'd0,
    OP_BANK_SWAP = 4'd1,
    OP_EQ_SWAP = 4'd2,
    OP_MASK_SET = 4'd3,
    OP_ENGINE_CTL = 4'd4,
    OP_CAPTURE_START = 4'd5
  } opcode_e;

  // tuser bits of a beam beat
  localparam int unsigned TuserSat = 0;  // [1:0] per sample
  localparam int unsigned TuserNewBank = 2;  // [3:2] per sample
  localparam int unsigned TuserOverrange = 4;  // [5:4] per sample


  // Register-file views of each unit. Sizes are the maxima, a reduced build
  // leaves the upper elements and beams unused.
  typedef struct packed {
    logic [ReleaseDelayWidth-1:0] release_delay;
    logic [FramePeriodWidth-1:0] frame_period;
    logic [MaxElem-1:0] elem_mask;
    logic elem_mask_write;  // pulse, APB wrote ELEM_MASK
    logic auto_realign;
    logic realign;  // pulse
  } ingest_cfg_t;

  typedef struct packed {
    logic aligned;
    logic align_done;  // pulse
    logic align_lost;  // pulse
    logic [MaxElem-1:0] marker_err;  // pulses
    logic [MaxElem-1:0] valid_err;  // pulses
    logic [MaxElem-1:0][1:0] overrange;  // samples at full scale this clock
    logic [MaxElem-1:0] elem_mask;  // effective mask
    index_t index;  // index of the beat now at the ingest output
    index_t frame_index;  // index of the last frame start
  } ingest_stat_t;

  typedef struct packed {
    logic [MaxBeam-1:0][BeamShiftWidth-1:0] shift;
  } beam_cfg_t;

  typedef struct packed {
    logic [MaxBeam-1:0] drop;  // pulses
    logic [MaxBeam-1:0][1:0] saturated;  // saturated samples this clock
    logic eq_saturated;  // a calibrated sample saturated this clock
  } beam_stat_t;

  typedef struct packed {
    logic [15:0] lookahead;
    index_t cmd_index;
    logic [31:0] cmd_op;
    logic push;  // pulse with cmd_op
    logic [31:0] imm_op;
    logic imm;  // pulse with imm_op
    logic flush;  // pulse
  } sched_cfg_t;

  typedef struct packed {
    logic push_accept;  // answers push in the next clock
    logic push_reject;
    logic imm_accept;
    logic imm_reject;
    logic late;  // pulse
    logic [3:0] fired;  // events fired this clock, 0 to 11
    logic [5:0] level;
    logic [15:0] armed;
    index_t next_index;
    index_t imm_index;
  } sched_stat_t;

  typedef struct packed {
    logic [5:0] num_aux;
    logic [7:0] commit_period;
    logic auto_swap;
    logic [3:0] acq_mu;
    logic [4:0] acq_leak;
    logic [3:0] trk_mu;
    logic [4:0] trk_leak;
    logic [3:0] smooth;
    logic [15:0] acq_len;
    logic [31:0] delta;
    logic [31:0] guard;
  } beam_adapt_cfg_t;

  typedef struct packed {
    logic snap_en;
    logic traj_per_update;
    logic [15:0] snap_interval;
    index_t snap_next;
    logic snap_next_write;  // pulse, SNAP_NEXT_HI written
    beam_adapt_cfg_t [MaxBeam-1:0] beam;
  } adapt_cfg_t;

  typedef struct packed {
    logic [MaxBeam-1:0] frozen;
    logic [MaxBeam-1:0] page;
    logic [MaxBeam-1:0] tripped;
    logic [MaxBeam-1:0] acquiring;
    logic [MaxBeam-1:0] update;  // pulses
    logic [MaxBeam-1:0] commit;  // pulses
    logic [MaxBeam-1:0] trip;  // pulses
    logic snap_drop;  // pulse
    logic [MaxBeam-1:0] swap;  // pulses, an engine commit went live on this beat
    index_t swap_index;  // index of sample 0 of this beat
    logic late_update;  // pulses, cascade roles only
    logic hold_timeout;
  } adapt_stat_t;

  typedef struct packed {
    logic enable;
    logic mode;
    logic source;
    logic [3:0] log2_block;
    logic [3:0] exp_shift;
    logic [3:0] log2_interval;
    logic latch;  // pulse
    logic release_copy;  // pulse
  } cov_cfg_t;

  typedef struct packed {
    logic held;
    logic valid;
    logic ready;  // pulse, result latched
    logic missed;  // pulse, block finished while held
    index_t index;  // last snapshot of the latched result
  } cov_stat_t;

  typedef struct packed {
    logic [2:0] mode;
    logic [1:0] source;
    logic on_event;
    logic [MaxElem-1:0] lanes;
    logic [8:0] length;
    logic [63:0] addr;
    logic start;  // pulse
    logic stop;  // pulse
  } cap_cfg_t;

  typedef struct packed {
    logic busy;
    logic done;
    logic error;
    logic [1:0] resp;
    logic [63:0] err_addr;
    logic done_pulse;
    logic error_pulse;
  } cap_stat_t;

  // Round half up, then arithmetic shift
  function automatic logic signed [63:0] round_shift(input logic signed [63:0] value,
                                                     input int unsigned shift);
    logic signed [63:0] half;
    if (shift == 0) return value;
    half = 64'sd1 <<< (shift - 1);
    return (value + half) >>> shift;
  endfunction

endpackage
