// Record path testbench: record words from the cascade model
package ndb_records_tb_pkg;
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;

  typedef logic [ContribWords-1:0][RecWidth-1:0] cwords_t;
  typedef logic [UpdateWords-1:0][RecWidth-1:0] uwords_t;

  // Count pulses of the unit
  localparam int PulseSeq = 0;
  localparam int PulseRetSeq = 1;
  localparam int PulseDrop = 2;
  localparam int PulseStale = 3;
  localparam int PulseDisagree = 4;
  localparam int PulseTimeout = 5;
  localparam int PulseFault = 6;
  localparam int Pulses = 7;
  localparam string PulseName[Pulses] = '{
      "seq_err", "ret_seq_err", "rec_drop", "stale", "disagree", "merge_timeout", "fault"
  };

  import "DPI-C" function void ndb_rt_pack_contribution(
    input  int     beam,
    input  int     is_void,
    input  int     frozen,
    input  int     timeout,
    input  int     fault,
    input  int     applied,
    input  int     snapshot,
    input  int     e_re,
    input  int     e_im,
    input  longint q,
    input  longint norm,
    output int     words  [8]
  );
  import "DPI-C" function void ndb_rt_unpack_contribution(
    input  int     words   [8],
    output int     beam,
    output int     is_void,
    output int     frozen,
    output int     timeout,
    output int     fault,
    output int     applied,
    output int     snapshot,
    output int     e_re,
    output int     e_im,
    output longint q,
    output longint norm
  );
  import "DPI-C" function void ndb_rt_merge(
    input  int upstream  [8],
    input  int own       [8],
    input  int hop_offset,
    output int merged    [8]
  );
  import "DPI-C" function void ndb_rt_timeout(
    input  int alone [8],
    output int merged[8]
  );
  import "DPI-C" function void ndb_rt_pack_update(
    input  int beam,
    input  int is_void,
    input  int trip,
    input  int commit,
    input  int leak,
    input  int shift,
    input  int snapshot,
    input  int g_re,
    input  int g_im,
    input  int apply,
    output int words   [5]
  );
  import "DPI-C" function void ndb_rt_unpack_update(
    input  int words   [5],
    output int beam,
    output int is_void,
    output int trip,
    output int commit,
    output int leak,
    output int shift,
    output int snapshot,
    output int g_re,
    output int g_im,
    output int apply
  );

  // Contribution records and their payload words (START set, SEQ zero)
  function automatic cwords_t contrib_words(input contrib_t record);
    int words[8];
    cwords_t packed_words;
    ndb_rt_pack_contribution(int'(record.beam), int'(record.is_void), int'(record.frozen),
                             int'(record.timeout), int'(record.fault), int'(record.applied),
                             int'(record.snap), int'(signed'(record.e_re)),
                             int'(signed'(record.e_im)), longint'(record.q),
                             longint'(record.norm), words);
    for (int i = 0; i < 8; i++) packed_words[i] = words[i];
    return packed_words;
  endfunction

  function automatic contrib_t words_contrib(input cwords_t packed_words);
    int words[8];
    int beam, is_void, frozen, timeout, fault, applied, snapshot, e_re, e_im;
    longint q, norm;
    contrib_t record;
    for (int i = 0; i < 8; i++) words[i] = int'(packed_words[i]);
    ndb_rt_unpack_contribution(words, beam, is_void, frozen, timeout, fault, applied, snapshot,
                               e_re, e_im, q, norm);
    record.beam = 2'(beam);
    record.is_void = 1'(is_void);
    record.frozen = 1'(frozen);
    record.timeout = 1'(timeout);
    record.fault = 1'(fault);
    record.applied = AppliedWidth'(applied);
    record.snap = RecPayloadWidth'(snapshot);
    record.e_re = RecPayloadWidth'(e_re);
    record.e_im = RecPayloadWidth'(e_im);
    record.q = RecSumWidth'(q);
    record.norm = RecSumWidth'(norm);
    return record;
  endfunction

  // Merge of an upstream record, already in this chip's index, with the own one
  function automatic contrib_t model_merge(input contrib_t upstream, input contrib_t own);
    int up_words[8], own_words[8], out_words[8];
    cwords_t up_packed = contrib_words(upstream);
    cwords_t own_packed = contrib_words(own);
    cwords_t out_packed;
    for (int i = 0; i < 8; i++) begin
      up_words[i] = int'(up_packed[i]);
      own_words[i] = int'(own_packed[i]);
    end
    ndb_rt_merge(up_words, own_words, 0, out_words);
    for (int i = 0; i < 8; i++) out_packed[i] = out_words[i];
    return words_contrib(out_packed);
  endfunction

  function automatic contrib_t model_timeout(input contrib_t alone);
    int in_words[8], out_words[8];
    cwords_t in_packed = contrib_words(alone);
    cwords_t out_packed;
    for (int i = 0; i < 8; i++) in_words[i] = int'(in_packed[i]);
    ndb_rt_timeout(in_words, out_words);
    for (int i = 0; i < 8; i++) out_packed[i] = out_words[i];
    return words_contrib(out_packed);
  endfunction

  // Update records, apply index beside them
  function automatic uwords_t update_words(input update_t record, input rec_index_t apply);
    int words[5];
    uwords_t packed_words;
    ndb_rt_pack_update(int'(record.beam), int'(record.is_void), int'(record.trip),
                       int'(record.commit), int'(record.leak), int'(record.shift),
                       int'(record.snap), int'(signed'(record.g_re)), int'(signed'(record.g_im)),
                       int'(apply), words);
    for (int i = 0; i < 5; i++) packed_words[i] = words[i];
    return packed_words;
  endfunction

  function automatic update_t words_update(input uwords_t packed_words, output rec_index_t apply);
    int words[5];
    int beam, is_void, trip, commit, leak, shift, snapshot, g_re, g_im, low;
    update_t record;
    for (int i = 0; i < 5; i++) words[i] = int'(packed_words[i]);
    ndb_rt_unpack_update(words, beam, is_void, trip, commit, leak, shift, snapshot, g_re, g_im,
                         low);
    record.beam = 2'(beam);
    record.is_void = 1'(is_void);
    record.trip = 1'(trip);
    record.commit = 1'(commit);
    record.leak = 5'(leak);
    record.shift = 6'(shift);
    record.snap = RecPayloadWidth'(snapshot);
    record.g_re = GainWidth'(g_re);
    record.g_im = GainWidth'(g_im);
    apply = RecPayloadWidth'(low);
    return record;
  endfunction

  // Record kinds as an engine forms them
  function automatic contrib_t pass_record(input int beam, input rec_index_t snap,
                                           input int applied, input int e_re, input int e_im,
                                           input longint q, input longint norm);
    contrib_t record = '0;
    record.beam = 2'(beam);
    record.snap = snap;
    record.applied = AppliedWidth'(applied);
    record.e_re = RecPayloadWidth'(e_re);
    record.e_im = RecPayloadWidth'(e_im);
    record.q = RecSumWidth'(q);
    record.norm = RecSumWidth'(norm);
    return record;
  endfunction

  function automatic contrib_t void_record(input int beam, input rec_index_t snap,
                                           input int applied, input bit frozen);
    contrib_t record = '0;
    record.beam = 2'(beam);
    record.snap = snap;
    record.applied = AppliedWidth'(applied);
    record.is_void = 1'b1;
    record.frozen = frozen;
    return record;
  endfunction

  function automatic contrib_t trip_record(input int beam, input rec_index_t snap,
                                           input int applied, input bit frozen);
    contrib_t record = void_record(beam, snap, applied, frozen);
    record.fault = 1'b1;
    return record;
  endfunction

  // A time-out void as an earlier merge forms it
  function automatic contrib_t timeout_record(input int beam, input rec_index_t snap,
                                              input int applied, input bit frozen);
    contrib_t record = void_record(beam, snap, applied, frozen);
    record.timeout = 1'b1;
    return record;
  endfunction

  // A head popped alone for want of a partner with its key
  function automatic contrib_t disagree_alone(input contrib_t record);
    contrib_t out = record;
    out.fault = 1'b1;
    out.is_void = 1'b1;
    out.e_re = '0;
    out.e_im = '0;
    out.q = '0;
    out.norm = '0;
    return out;
  endfunction

  function automatic string contrib_text(input contrib_t r);
    int e_re = {{(32 - RecPayloadWidth) {r.e_re[RecPayloadWidth-1]}}, r.e_re};
    int e_im = {{(32 - RecPayloadWidth) {r.e_im[RecPayloadWidth-1]}}, r.e_im};
    return $sformatf(
        "beam %0d snap %07h void %0d frozen %0d timeout %0d fault %0d applied %0d e (%0d, %0d) q %0h norm %0h",
        r.beam, r.snap, r.is_void, r.frozen, r.timeout, r.fault, r.applied, e_re, e_im, r.q,
        r.norm);
  endfunction

  function automatic string update_text(input update_t r);
    int g_re = {{(32 - GainWidth) {r.g_re[GainWidth-1]}}, r.g_re};
    int g_im = {{(32 - GainWidth) {r.g_im[GainWidth-1]}}, r.g_im};
    return $sformatf(
        "beam %0d snap %07h void %0d trip %0d commit %0d leak %0d h %0d g (%0d, %0d)", r.beam,
        r.snap, r.is_void, r.trip, r.commit, r.leak, r.shift, g_re, g_im);
  endfunction

endpackage
