// Link model of one hop: fixed latency, drops, late beats, index and marker faults
class ndb_cas_link;
  typedef struct {
    bit valid;
    bit marker;
    logic [63:0] index;
    logic [383:0] data;
    bit rec_valid;
    logic [31:0] rec;
    bit reserved;
  } slot_t;

  typedef struct {
    bit valid;
    logic [31:0] rec;
  } word_t;

  int hop;
  int latency;
  virtual ndb_link_tb_if up;
  virtual ndb_link_tb_if down;
  slot_t slots[longint];
  word_t ret_slots[longint];

  // faults on beats, keyed by the sender's index
  bit drop[longint];
  bit unmark[longint];
  logic [63:0] corrupt[longint];
  longint advance[longint];
  int delay[longint];
  int displaced;

  // every index from jump_from on moved by jump, as a sender with a new index base
  longint jump_from;
  longint jump;

  // record words put on the hop by the testbench, keyed by clock, and drops by position
  logic [31:0] inject[longint];
  int rec_passed;
  bit rec_drop[int];
  int ret_passed;
  bit ret_drop[int];

  // record words put straight on the receiving ports, keyed by the clock they are there
  logic [31:0] rec_at[longint];
  logic [31:0] ret_at[longint];
  logic [31:0] rec_seen[$];
  logic [31:0] ret_seen[$];
  longint rec_seen_at[$];
  longint ret_seen_at[$];
  int ret_total;
  longint beats_seen;

  // clocks and sender's indices of the marked beats at the receiving port
  longint marker_seen_at[$];
  logic [63:0] marker_seen_index[$];

  function new(int hop, int latency);
    this.hop = hop;
    this.latency = latency;
    up = ndb_cas_vifs::link[hop-1];
    down = ndb_cas_vifs::link[hop];
    displaced = 0;
    rec_passed = 0;
    ret_passed = 0;
    ret_total = 0;
    beats_seen = 0;
    jump_from = -1;
    jump = 0;
    down.in_valid = 1'b0;
    down.in_marker = 1'b0;
    down.in_index = '0;
    down.in_data = '0;
    down.in_rec_valid = 1'b0;
    down.in_rec = '0;
    up.ret_in_valid = 1'b0;
    up.ret_in_rec = '0;
  endfunction

  function void clear_faults();
    drop.delete();
    unmark.delete();
    corrupt.delete();
    advance.delete();
    delay.delete();
    jump_from = -1;
    jump = 0;
  endfunction

  function void tick(longint cycle);
    slot_t sent;
    slot_t beat;
    slot_t got;
    word_t ret;
    word_t ret_got;
    longint target;

    sent.valid = up.out_valid;
    sent.marker = up.out_marker;
    sent.index = up.out_index;
    sent.data = up.out_data;
    sent.rec_valid = up.out_rec_valid;
    sent.rec = up.out_rec;
    sent.reserved = 0;
    if (inject.exists(cycle)) begin
      if (sent.rec_valid) ndb_log::error($sformatf("hop %0d: injected word meets a sent word", hop));
      sent.rec_valid = 1'b1;
      sent.rec = inject[cycle];
    end
    if (sent.rec_valid) begin
      if (rec_drop.exists(rec_passed)) sent.rec_valid = 1'b0;
      rec_passed++;
    end

    // beat faults
    target = cycle + longint'(latency);
    if (sent.valid) begin
      logic [63:0] index;
      index = sent.index;
      if (drop.exists(index)) sent.valid = 1'b0;
      if (unmark.exists(index)) sent.marker = 1'b0;
      if (corrupt.exists(index)) sent.index = index ^ corrupt[index];
      if (advance.exists(index)) sent.index = index + 64'(advance[index]);
      if (jump_from >= 0 && longint'(index) >= jump_from) sent.index = index + 64'(jump);
      if (sent.valid && delay.exists(index)) begin
        beat = sent;
        beat.rec_valid = 1'b0;
        beat.reserved = 1'b1;
        slots[target+longint'(delay[index])] = beat;
        sent.valid = 1'b0;
      end
    end
    if (!sent.valid) begin
      sent.marker = 1'b0;
      sent.index = '0;
      sent.data = '0;
    end
    if (slots.exists(target) && slots[target].reserved) begin
      if (sent.valid) displaced++;
      slots[target].rec_valid = sent.rec_valid;
      slots[target].rec = sent.rec;
    end else begin
      slots[target] = sent;
    end

    // delivery
    got.valid = 1'b0;
    got.marker = 1'b0;
    got.index = '0;
    got.data = '0;
    got.rec_valid = 1'b0;
    got.rec = '0;
    got.reserved = 1'b0;
    if (slots.exists(cycle)) begin
      got = slots[cycle];
      slots.delete(cycle);
    end
    down.in_valid = got.valid;
    down.in_marker = got.marker;
    down.in_index = got.index;
    down.in_data = got.data;
    if (rec_at.exists(cycle)) begin
      if (got.rec_valid) ndb_log::error($sformatf("hop %0d: word put on cas_in_rec meets a sent word", hop));
      got.rec_valid = 1'b1;
      got.rec = rec_at[cycle];
    end
    down.in_rec_valid = got.rec_valid;
    down.in_rec = got.rec;
    if (got.valid) beats_seen++;
    if (got.valid && got.marker) begin
      marker_seen_at.push_back(cycle);
      marker_seen_index.push_back(got.index);
    end
    if (got.rec_valid) begin
      rec_seen.push_back(got.rec);
      rec_seen_at.push_back(cycle);
    end

    // return link, same latency
    ret.valid = down.ret_out_valid;
    ret.rec = down.ret_out_rec;
    if (ret.valid) begin
      if (ret_drop.exists(ret_passed)) ret.valid = 1'b0;
      ret_passed++;
    end
    ret_slots[target] = ret;
    ret_got.valid = 1'b0;
    ret_got.rec = '0;
    if (ret_slots.exists(cycle)) begin
      ret_got = ret_slots[cycle];
      ret_slots.delete(cycle);
    end
    if (ret_at.exists(cycle)) begin
      if (ret_got.valid) ndb_log::error($sformatf("hop %0d: word put on ret_in meets a forwarded word", hop));
      ret_got.valid = 1'b1;
      ret_got.rec = ret_at[cycle];
    end
    up.ret_in_valid = ret_got.valid;
    up.ret_in_rec = ret_got.rec;
    if (ret_got.valid) begin
      ret_total++;
      ret_seen.push_back(ret_got.rec);
      ret_seen_at.push_back(cycle);
    end
  endfunction
endclass
