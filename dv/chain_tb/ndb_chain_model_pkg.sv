// Chain testbench: cascade model and scene over DPI
package ndb_chain_model_pkg;

  localparam int KindUpdate = 0;
  localparam int KindCommit = 1;

  import "DPI-C" function int ndb_ch_init(
    input int chips,
    input int beams
  );
  import "DPI-C" function void ndb_ch_set_cfg(
    input int chip,
    input int beam,
    input int num_aux,
    input int commit_period,
    input int auto_swap,
    input int acq_mu,
    input int acq_leak,
    input int trk_mu,
    input int trk_leak,
    input int smooth,
    input int acq_len,
    input int delta,
    input int guard
  );
  import "DPI-C" function void ndb_ch_set_offset(
    input int chip,
    input longint offset
  );
  import "DPI-C" function int ndb_ch_write_page(
    input int chip,
    input int beam,
    input int page,
    input int word,
    input int re[64],
    input int im[64]
  );
  import "DPI-C" function void ndb_ch_event(
    input int chips,
    input int beam,
    input int run,
    input int clear_wa,
    input int page
  );
  import "DPI-C" function void ndb_ch_chip_reset(
    input int chip,
    input int hard
  );
  import "DPI-C" function void ndb_ch_snapshot(
    input longint index,
    input int x_re[256],
    input int x_im[256],
    input int dropped,
    input int absent,
    input int timeout[4],
    input int late[4]
  );
  import "DPI-C" function int ndb_ch_pop(
    input int chip,
    output int kind,
    output int beam,
    output int tripped,
    output int guard,
    output int swap,
    output int num_aux,
    output int snapshot,
    output int wa_re[63],
    output int wa_im[63],
    output int w_re[64],
    output int w_im[64]
  );
  import "DPI-C" function void ndb_ch_status(
    input int chip,
    input int beam,
    output int frozen,
    output int page,
    output int tripped,
    output int applied,
    output int updates,
    output int commits,
    output int trips,
    output int voids,
    output int late,
    output int faults,
    output int acquiring
  );
  import "DPI-C" function void ndb_ch_wa(
    input  int chip,
    input  int beam,
    output int re  [63],
    output int im  [63]
  );
  import "DPI-C" function void ndb_ch_trace(
    input int beam,
    input int chip,
    output int own[5],
    output int sent[5],
    output int update[8]
  );

  import "DPI-C" function int ndb_ch_uc1_setup(
    input int  chips,
    input int  scene_seed,
    input int  start_seed,
    input real spread
  );
  import "DPI-C" function int ndb_ch_uc1_aux();
  import "DPI-C" function real ndb_ch_uc1_lcmv_db();
  import "DPI-C" function real ndb_ch_uc1_block_db();
  import "DPI-C" function real ndb_ch_uc1_bound_db();
  import "DPI-C" function int ndb_ch_uc1_clipped();
  import "DPI-C" function void ndb_ch_uc1_page_word(
    input  int chip,
    input  int word,
    output int re  [64],
    output int im  [64]
  );
  import "DPI-C" function void ndb_ch_uc1_start_word(
    input  int chip,
    input  int beam,
    output int re  [64],
    output int im  [64]
  );
  import "DPI-C" function void ndb_ch_uc1_start_error(
    input int chip,
    input int beam,
    input int wa_re[63],
    input int wa_im[63],
    output real target_rms,
    output real error_rms
  );
  import "DPI-C" function void ndb_ch_uc1_snapshot(
    output int x_re[256],
    output int x_im[256]
  );
  import "DPI-C" function void ndb_ch_noise_snapshot(
    input int chips,
    output int x_re[256],
    output int x_im[256],
    input real sigma
  );
  import "DPI-C" function real ndb_ch_uc1_sinr_db(
    input int w_re[256],
    input int w_im[256]
  );

endpackage
