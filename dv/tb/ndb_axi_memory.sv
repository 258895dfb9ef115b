// AXI4 memory slave with random delays and injected SLVERR and DECERR
class ndb_axi_memory;
  typedef struct {
    logic [3:0] id;
    longint addr;
    int len;
    int beat;
    logic [1:0] resp;
  } burst_t;

  typedef struct {
    logic [3:0] id;
    logic [1:0] resp;
    int delay;
  } write_resp_t;

  virtual ndb_axi_tb_if vif;
  ndb_rng rng;
  int ready_percent;
  int slverr_percent;
  int decerr_percent;
  int max_delay;
  // Read bursts from this address upward get error_resp, when not negative
  longint error_from;
  // Read beats from error_beat_from up to error_beat_until get error_resp,
  // also inside a burst, when error_beat_from is not negative and
  // error_beat_until is negative or above the beat
  longint error_beat_from;
  longint error_beat_until;
  logic [1:0] error_resp;
  logic [127:0] mem[longint];
  burst_t writes[$];
  burst_t reads[$];
  write_resp_t responses[$];
  bit b_shown;
  bit r_shown;
  int r_delay;
  int write_bursts;
  int read_bursts;

  function new(virtual ndb_axi_tb_if vif, int seed);
    this.vif = vif;
    rng = new(longint'(seed) * 13 + 5);
    ready_percent = 70;
    slverr_percent = 0;
    decerr_percent = 0;
    max_delay = 8;
    error_from = -1;
    error_beat_from = -1;
    error_beat_until = -1;
    error_resp = 2'b11;
    b_shown = 0;
    r_shown = 0;
    r_delay = 0;
    write_bursts = 0;
    read_bursts = 0;
  endfunction

  function void reset();
    writes.delete();
    reads.delete();
    responses.delete();
    b_shown = 0;
    r_shown = 0;
    vif.awready = 1'b0;
    vif.wready = 1'b0;
    vif.bvalid = 1'b0;
    vif.bid = '0;
    vif.bresp = '0;
    vif.arready = 1'b0;
    vif.rvalid = 1'b0;
    vif.rid = '0;
    vif.rdata = '0;
    vif.rresp = '0;
    vif.rlast = 1'b0;
  endfunction

  function logic [1:0] pick_resp();
    if (rng.chance(decerr_percent)) return 2'b11;
    if (rng.chance(slverr_percent)) return 2'b10;
    return 2'b00;
  endfunction

  // Every decision is made at the falling edge from the master's outputs of
  // this clock, so a handshake is known as soon as both sides are driven
  function void tick();
    burst_t burst;

    // write address
    vif.awready = rng.chance(ready_percent);
    if (vif.awvalid && vif.awready) begin
      ndb_digest::observe($sformatf(
                          "axi aw id %h addr %h len %h size %h burst %h lock %b cache %h prot %h qos %h",
                          vif.awid,
                          vif.awaddr,
                          vif.awlen,
                          vif.awsize,
                          vif.awburst,
                          vif.awlock,
                          vif.awcache,
                          vif.awprot,
                          vif.awqos
                          ));
      burst.id   = vif.awid;
      burst.addr = longint'(vif.awaddr);
      burst.len  = int'(vif.awlen);
      burst.beat = 0;
      burst.resp = pick_resp();
      writes.push_back(burst);
      write_bursts++;
    end

    // write data, in address order
    vif.wready = writes.size() > 0 && rng.chance(ready_percent);
    if (vif.wvalid && vif.wready) begin
      longint word;
      ndb_digest::observe($sformatf(
                          "axi w data %h strb %h last %b", vif.wdata, vif.wstrb, vif.wlast));
      if (ndb_digest::enabled) ndb_digest::axi_writes++;
      word = (writes[0].addr >> 4) + writes[0].beat;
      if (writes[0].resp == 2'b00) begin
        logic [127:0] old;
        old = mem.exists(word) ? mem[word] : '0;
        for (int i = 0; i < 16; i++) if (vif.wstrb[i]) old[8*i+:8] = vif.wdata[8*i+:8];
        mem[word] = old;
      end
      if (vif.wlast != (writes[0].beat == writes[0].len))
        ndb_log::error($sformatf(
                       "AXI WLAST %0d on beat %0d of a %0d-beat burst",
                       vif.wlast,
                       writes[0].beat,
                       writes[0].len + 1
                       ));
      writes[0].beat++;
      if (vif.wlast) begin
        write_resp_t resp;
        resp.id = writes[0].id;
        resp.resp = writes[0].resp;
        resp.delay = rng.range(0, max_delay);
        responses.push_back(resp);
        void'(writes.pop_front());
      end
    end

    // write response
    if (!b_shown && responses.size() > 0) begin
      if (responses[0].delay > 0) responses[0].delay--;
      else b_shown = 1;
    end
    vif.bvalid = b_shown;
    vif.bid = b_shown ? responses[0].id : '0;
    vif.bresp = b_shown ? responses[0].resp : '0;
    if (b_shown && vif.bready) begin
      ndb_digest::observe("axi b");
      void'(responses.pop_front());
      b_shown = 0;
    end

    // read address
    vif.arready = rng.chance(ready_percent);
    if (vif.arvalid && vif.arready) begin
      ndb_digest::observe($sformatf(
                          "axi ar id %h addr %h len %h size %h burst %h lock %b cache %h prot %h qos %h",
                          vif.arid,
                          vif.araddr,
                          vif.arlen,
                          vif.arsize,
                          vif.arburst,
                          vif.arlock,
                          vif.arcache,
                          vif.arprot,
                          vif.arqos
                          ));
      burst.id   = vif.arid;
      burst.addr = longint'(vif.araddr);
      burst.len  = int'(vif.arlen);
      burst.beat = 0;
      burst.resp = pick_resp();
      if (error_from >= 0 && burst.addr >= error_from) burst.resp = error_resp;
      reads.push_back(burst);
      read_bursts++;
    end

    // read data
    if (!r_shown && reads.size() > 0) begin
      if (r_delay > 0) r_delay--;
      else r_shown = 1;
    end
    if (r_shown) begin
      longint word;
      word = (reads[0].addr >> 4) + reads[0].beat;
      vif.rvalid = 1'b1;
      vif.rid = reads[0].id;
      vif.rdata = mem.exists(word) ? mem[word] : '0;
      vif.rresp = reads[0].resp;
      if (error_beat_from >= 0 && (word << 4) >= error_beat_from &&
          (error_beat_until < 0 || (word << 4) < error_beat_until))
        vif.rresp = error_resp;
      vif.rlast = reads[0].beat == reads[0].len;
      if (vif.rready) begin
        ndb_digest::observe("axi r");
        reads[0].beat++;
        if (reads[0].beat > reads[0].len) begin
          void'(reads.pop_front());
          r_delay = rng.range(0, max_delay);
        end
        r_shown = 0;
      end
    end else begin
      vif.rvalid = 1'b0;
      vif.rlast  = 1'b0;
    end
  endfunction
endclass
