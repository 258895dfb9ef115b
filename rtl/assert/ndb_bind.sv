// Checker bindings, simulation and lint only

bind ndb_ram_sp ndb_ram_sp_chk #(
    .Depth(Depth)
) u_ram_sp_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind ndb_ram_cols ndb_ram_cols_chk #(
    .Depth(Depth),
    .Cols (Cols)
) u_ram_cols_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .re   (re),
    .we   (we),
    .addr (addr)
);

bind ndb_sat_counter ndb_sat_counter_chk #(
    .Width (Width),
    .MaxInc(MaxInc)
) u_sat_counter_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .inc  (inc),
    .count(count)
);

bind ndb_equalizer ndb_equalizer_chk #(
    .NumElem     (NumElem),
    .NumBeam     (NumBeam),
    .Taps        (Taps),
    .Latency     (Latency),
    .RoundedWidth(RoundedWidth)
) u_equalizer_chk (
    .clk(clk),
    .rst_n(rst_n),
    .soft_rst(soft_rst),
    .in_valid(in.valid),
    .in_index(in.index),
    .in_flags({
      in.frame,
      in.overrange,
      in.ev_bank,
      in.ev_engine,
      in.ev_eq,
      in.ev_mask,
      in.ev_capture,
      in.engine_op
    }),
    .in_ev_eq(in.ev_eq),
    .out_valid(out.valid),
    .out_index(out.index),
    .out_flags({
      out.frame,
      out.overrange,
      out.ev_bank,
      out.ev_engine,
      out.ev_eq,
      out.ev_mask,
      out.ev_capture,
      out.engine_op
    }),
    .rounded(rounded),
    .out_data(out.data),
    .sat_flags(sat_flags),
    .saturated(saturated),
    .mem_req(mem.req),
    .mem_done(mem.done),
    .mem_error(mem.error),
    .swap(swap),
    .active(active)
);

bind ndb_combiner ndb_combiner_chk #(
    .NumElem (NumElem),
    .NumBeam (NumBeam),
    .Latency (Latency),
    .SumWidth(SumWidth)
) u_combiner_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .soft_rst      (soft_rst),
    .in_valid      (in.valid),
    .in_index      (in.index),
    .in_overrange  (in.overrange),
    .in_ev_capture (in.ev_capture),
    .in_new_bank   (weights.new_bank),
    .out_valid     (out.valid),
    .out_index     (out.index),
    .out_overrange (out.overrange),
    .out_ev_capture(out.ev_capture),
    .out_new_bank  (out.new_bank),
    .tree_sum      (tree_sum),
    .link_shift    (link_shift),
    .out_frame     (out.frame),
    .out_data      (out.data)
);

bind ndb_ingest_lane ndb_ingest_lane_chk #(
    .Depth(Depth)
) u_ingest_lane_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .flush  (flush),
    .write  (write),
    .read   (read),
    .active (active),
    .started(started_q)
);

bind ndb_ingest ndb_ingest_chk #(
    .NumElem  (NumElem),
    .NumTarget(NumTarget)
) u_ingest_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .soft_rst       (soft_rst),
    .running        (running),
    .playback_active(playback_now),
    .index_out      (index_out),
    .out_valid      (out_valid_q),
    .out_frame      (out_frame_q),
    .out_data       (out_data_q),
    .out_overrange  (out_overrange_q),
    .out_event      (out_event_q),
    .out_event_seen (|{out.ev_bank, out.ev_engine, out.ev_eq, out.ev_mask, out.ev_capture}),
    .slot_armed     (slot_armed),
    .slot_index     (slot_index),
    .fire           (fire)
);

bind ndb_schedule ndb_schedule_chk #(
    .NumTarget (NumTarget),
    .EntryWidth($bits(entry_t)),
    .Depth     (Depth)
) u_schedule_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .push       (cfg.push),
    .imm        (cfg.imm),
    .cmd_index  (cfg.cmd_index),
    .lookahead  (cfg.lookahead),
    .push_accept(push_accept_q),
    .push_reject(push_reject_q),
    .imm_accept (imm_accept_q),
    .imm_reject (imm_reject_q),
    .level      (level_q),
    .queue      ({queue_q}),
    .slot_armed (slot_armed_q),
    .slot_load  (load_head | load_imm),
    .fired      (fired),
    .pending    (pending_q),
    .now_index  (events.index),
    .late_thr   (late_thr_q),
    .imm_place  (imm_place_q)
);

bind ndb_weight_bank ndb_weight_bank_chk #(
    .NumElem(NumElem),
    .NumBeam(NumBeam)
) u_weight_bank_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in.valid),
    .ev_bank     (in.ev_bank),
    .commit_valid(commit.valid),
    .commit_beam (commit.beam),
    .commit_swap (commit.swap),
    .commit_owned(commit.owned),
    .active      (active_q),
    .shadow      (shadow_q),
    .weight      (weights.weight),
    .new_bank    (weights.new_bank),
    .mem_req     (mem.req),
    .mem_write   (mem.write),
    .mem_addr    (mem.addr),
    .mem_done    (mem.done),
    .mem_error   (mem.error)
);

bind ndb_beam_out ndb_beam_out_chk #(
    .NumBeam(NumBeam)
) u_beam_out_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .soft_rst     (soft_rst),
    .in_valid     (in.valid),
    .in_data      (in.data),
    .in_saturated (in.saturated),
    .in_incomplete(in.incomplete),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tuser (m_axis_tuser),
    .drop         (drop),
    .saturated    (saturated)
);

bind ndb_regs ndb_regs_chk u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr),
    .prdata(prdata),
    .mem_req({mem_capture.req, mem_cov.req, mem_engine.req, mem_weight.req, mem_eq.req}),
    .mem_done({mem_capture.done, mem_cov.done, mem_engine.done, mem_weight.done, mem_eq.done}),
    .mem_error({
      mem_capture.error, mem_cov.error, mem_engine.error, mem_weight.error, mem_eq.error
    }),
    .mem_addr(mem_eq.addr),
    .mem_write(mem_eq.write),
    .mem_wdata(mem_eq.wdata),
    .push(sched_cfg.push),
    .push_accept(sched_stat.push_accept),
    .push_reject(sched_stat.push_reject),
    .imm(sched_cfg.imm),
    .imm_accept(sched_stat.imm_accept),
    .imm_reject(sched_stat.imm_reject),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .irq(irq),
    .soft_rst_early(soft_rst),
    .ctrl_soft_rst(ctrl[CtrlSoftResetLsb]),
    .cas_cfg(cas_cfg)
);

bind ndb_top ndb_top_chk #(
    .NumBeam(NumBeam)
) u_top_chk (
    .clk(clk),
    .rst_sync_n(rst_sync_n),
    .soft_rst(ingest_soft_rst),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tuser(m_axis_tuser),
    .pready(pready),
    .irq(irq),
    .axi_handshake({m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready}),
    .soft_rst_early(soft_rst_early),
    .staged_rst_all  (&{
      u_regs.rst_n,
      u_ingest.rst_n,
      u_schedule.rst_n,
      u_beam_out.rst_n,
      u_snapshot.rst_n,
      u_capture.rst_n,
      u_equalizer.rst_n,
      u_equalizer.bank_rst_n,
      u_combiner.rst_n,
      u_weight_bank.rst_n,
      u_weight_bank.bank_rst_n,
      u_engine.rst_n,
      u_engine.u_adapt.u_tail.u_update.wa_rst_n,
      u_covariance.rst_n
    }),
    .staged_rst_any  (|{
      u_regs.rst_n,
      u_ingest.rst_n,
      u_schedule.rst_n,
      u_beam_out.rst_n,
      u_snapshot.rst_n,
      u_capture.rst_n,
      u_equalizer.rst_n,
      u_equalizer.bank_rst_n,
      u_combiner.rst_n,
      u_weight_bank.rst_n,
      u_weight_bank.bank_rst_n,
      u_engine.rst_n,
      u_engine.u_adapt.u_tail.u_update.wa_rst_n,
      u_covariance.rst_n
    }),
    .staged_soft_all (&{
      u_ingest.soft_rst,
      u_schedule.soft_rst,
      u_cascade.soft_rst,
      u_beam_out.soft_rst,
      u_snapshot.soft_rst,
      u_equalizer.soft_rst,
      u_combiner.soft_rst,
      u_engine.soft_rst,
      u_engine.u_adapt.u_tail.u_update.wa_flush,
      u_covariance.soft_rst
    }),
    .staged_soft_any (|{
      u_ingest.soft_rst,
      u_schedule.soft_rst,
      u_cascade.soft_rst,
      u_beam_out.soft_rst,
      u_snapshot.soft_rst,
      u_equalizer.soft_rst,
      u_combiner.soft_rst,
      u_engine.soft_rst,
      u_engine.u_adapt.u_tail.u_update.wa_flush,
      u_covariance.soft_rst
    }),
    .regs_rst_n(u_regs.rst_n),
    .beam_out_rst_n(u_beam_out.rst_n),
    .capture_rst_n(u_capture.rst_n),
    .capture_soft_rst(u_capture.soft_rst)
);

bind ndb_top ndb_cascade_reset_chk #(
    .NumBeam(NumBeam)
) u_cascade_reset_chk (
    .clk              (clk),
    .rst_sync_n       (rst_sync_n),
    .cascade_rst_n    (cascade_rst_n),
    .cas_out_valid    (cas_out_valid),
    .cas_out_marker   (cas_out_marker),
    .cas_out_index    (cas_out_index),
    .cas_out_data     (cas_out_data),
    .cas_out_rec_valid(cas_out_rec_valid),
    .cas_out_rec      (cas_out_rec),
    .ret_out_valid    (ret_out_valid),
    .ret_out_rec      (ret_out_rec)
);

bind ndb_snapshot ndb_snapshot_chk #(
    .NumElem  (NumElem),
    .NumBeam  (NumBeam),
    .DropDepth(DropDepth)
) u_snapshot_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .soft_rst      (soft_rst),
    .cascade       (cascade),
    .valid         (snap.valid),
    .ready         (snap.ready),
    .has_data      (snap.has_data),
    .dropped       (snap.dropped),
    .buffer        (snap.buffer),
    .index         (snap.index),
    .event_valid   (snap.event_valid),
    .event_op      (snap.event_op),
    .event_pages   (snap.event_pages),
    .release_buffer(snap.release_buffer),
    .busy          (busy),
    .capture       (capture),
    .capture_buffer(capture_buffer),
    .capture_drop  (capture_drop),
    .drop_index    (hit_index_q),
    .drop_push     (drop_push),
    .drop_full     (drop_full),
    .drop_count    (drop_count),
    .drop_lost     (drop_lost),
    .x             (snap.x),
    .slot_valid    (slot_valid),
    .slot_op       (slot_op),
    .slot_pages    (slot_pages),
    .drop_queue    (drop_queue),
    .drop_read     (drop_read),
    .queued_events (queued_events),
    .pending_pages (pending_pages)
);

bind ndb_engine ndb_adapt_chk #(
    .NumBeam(NumBeam)
) u_adapt_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .soft_rst      (soft_rst),
    .snap_valid    (snap.valid),
    .snap_ready    (snap.ready),
    .snap_has_data (snap.has_data),
    .snap_dropped  (snap.dropped),
    .snap_buffer   (snap.buffer),
    .snap_event_valid(snap.event_valid),
    .snap_event_pages(snap.event_pages),
    .take_item     (u_adapt.u_seq.take_item),
    .take_loose    (u_adapt.u_seq.take_loose),
    .apply_events  (u_adapt.u_seq.apply_events),
    .release_buffer(snap.release_buffer),
    .page_valid    (page_bus.valid),
    .page_last     (page_bus.last),
    .page_do_commit(page_bus.do_commit),
    .page_beam     (page_bus.beam),
    .commit_valid  (formed_bus.valid),
    .commit_beam   (formed_bus.beam),
    .write_valid   (commit.valid),
    .write_beam    (commit.beam),
    .commit_owned  (commit.owned),
    .frozen        (frozen),
    .page_sel      (page_sel),
    .page_held     (page_held),
    .ram_write     (u_cstore.ram_we),
    .ram_write_beam(u_cstore.cmd_beam),
    .ram_write_page(u_cstore.cmd_page),
    .mem_req       (mem.req),
    .mem_write     (mem.write),
    .mem_addr      (mem.addr),
    .mem_done      (mem.done),
    .cascade       (cascade),
    .contrib_valid (contrib_valid),
    .contrib_beam  (contrib.beam),
    .contrib_void  (contrib.is_void),
    .held          (u_adapt.u_hold.held),
    .held_commit   (commit_write),
    .hold_applied  (u_adapt.hold_applied),
    .hold_release  (u_adapt.hold_release),
    .hold_trip     (u_adapt.hold_trip),
    .update_valid  (update_valid),
    .update_beam   (update_beam)
);

bind ndb_adapt_contrib ndb_adapt_contrib_chk #(
    .NumBeam(NumBeam)
) u_adapt_contrib_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .contrib_valid(contrib_valid),
    .contrib      (contrib)
);

bind ndb_adapt_hold ndb_adapt_hold_chk #(
    .NumBeam(NumBeam)
) u_adapt_hold_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .held        (held),
    .fire        (fire),
    .hold_valid  (hold_valid),
    .hold_beam   (hold_beam),
    .wb_valid    (wb_valid),
    .wb_beam     (wb_beam),
    .applied     (applied),
    .commit_write(commit_write),
    .trip_valid  (trip_valid)
);

bind ndb_covariance ndb_covariance_chk #(
    .NumElem(NumElem),
    .Rows   (Rows)
) u_covariance_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .soft_rst    (soft_rst),
    .restart     (restart),
    .take        (take),
    .snap_pending(snap_pending_q),
    .snap_result (snap_result_q),
    .kept        (kept_q),
    .pass_start  (start_snap),
    .issuing     (issuing_q && !pass_q.hold),
    .operand_next(ctl_q[0].valid && !ctl_q[0].hold && !ctl_q[0].last),
    .operand     (pass_x_q),
    .acc_read    (ctl_q[ReadStage].valid && !ctl_q[ReadStage].zero),
    .acc_write   (ctl_q[WriteStage].valid && ctl_q[WriteStage].acc_write),
    .read_issue  (read_issue),
    .flip        (flip),
    .release_copy(cfg.release_copy),
    .mem_req     (mem.req),
    .mem_done    (mem.done),
    .held        (stat.held),
    .valid       (stat.valid),
    .ready       (stat.ready),
    .missed      (stat.missed),
    .index       (stat.index)
);

bind ndb_capture ndb_capture_chk #(
    .Cols     (CapCols),
    .ChunkCols(ChunkCols)
) u_capture_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .soft_rst       (soft_rst),
    .busy           (stat.busy),
    .stop           (cfg.stop),
    .capturing      (state_q == StCapture),
    .filling        (state_q == StFill),
    .draining       (state_q == StDrain),
    .win_writing    (state_q == StWinData && win_write_q),
    .cols_done      (pack_valid && !pack_record_valid),
    .record         (pack_record_valid),
    .fill_pair      (fill_write),
    .row_open       ((32'(cap_ptr_q) & (CapCols - 1)) != 0),
    .col_read       (ram_re),
    .col_write      (ram_we),
    .col_taken      (ram_taken),
    .wbeat_valid    (wbeat_valid),
    .wbeat_ready    (wbeat_ready),
    .drain_read_all (drain_read_all),
    .soft_rst_ready (soft_rst_ready),
    .mem_req        (mem.req),
    .mem_done       (mem.done),
    .mem_error      (mem.error),
    .playback_active(playback.active),
    .playback_take  (playback.take),
    .m_axi_awid     (m_axi_awid),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awsize   (m_axi_awsize),
    .m_axi_awburst  (m_axi_awburst),
    .m_axi_awlock   (m_axi_awlock),
    .m_axi_awcache  (m_axi_awcache),
    .m_axi_awprot   (m_axi_awprot),
    .m_axi_awqos    (m_axi_awqos),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_wdata    (m_axi_wdata),
    .m_axi_wstrb    (m_axi_wstrb),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_bvalid   (m_axi_bvalid),
    .m_axi_bready   (m_axi_bready),
    .m_axi_arid     (m_axi_arid),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_arsize   (m_axi_arsize),
    .m_axi_arburst  (m_axi_arburst),
    .m_axi_arlock   (m_axi_arlock),
    .m_axi_arcache  (m_axi_arcache),
    .m_axi_arprot   (m_axi_arprot),
    .m_axi_arqos    (m_axi_arqos),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_rlast    (m_axi_rlast),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready)
);
bind ndb_top ndb_cover #(
    .NumElem(NumElem),
    .NumBeam(NumBeam)
) u_cover (
    .*,
    .soft_rst(ingest_soft_rst)
);

bind ndb_ram_2p ndb_ram_2p_chk #(
    .Depth(Depth)
) u_ram_2p_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .we   (we),
    .waddr(waddr),
    .re   (re),
    .raddr(raddr)
);

// The cascade checkers that compare the cascade with the units that rst_n
// clears at once also take the block reset. The cascade and its units sit
// only in ndb_top, so an upward reference reaches its synchronizer. The
// record testbench has a synchronizer of the same name for the record unit.
bind ndb_cascade ndb_cascade_link_chk #(
    .NumBeam(NumBeam)
) u_cascade_link_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .block_rst_n      (u_reset_sync.rst_sync_n),
    .soft_rst         (soft_rst),
    .role             (cfg.role),
    .part_valid       (part.valid),
    .part_frame       (part.frame),
    .part_index       (part.index),
    .cas_in_rec_valid (cas_in_rec_valid),
    .cas_in_rec       (cas_in_rec),
    .cas_out_valid    (cas_out_valid),
    .cas_out_marker   (cas_out_marker),
    .cas_out_index    (cas_out_index),
    .cas_out_data     (cas_out_data),
    .cas_out_rec_valid(cas_out_rec_valid),
    .cas_out_rec      (cas_out_rec),
    .ret_in_valid     (ret_in_valid),
    .ret_in_rec       (ret_in_rec),
    .ret_out_valid    (ret_out_valid),
    .ret_out_rec      (ret_out_rec),
    .out_valid        (out.valid),
    .out_incomplete   (out.incomplete),
    .stat             (stat),
    .joined           (u_records.joined),
    .returns_open     (u_records.returns_open),
    .down_taken       (u_records.down_taken)
);

bind ndb_cascade ndb_cascade_rx_chk #(
    .KeyWidth(KeyWidth),
    .Depth   (ElasticDepth)
) u_cascade_rx_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .block_rst_n (u_reset_sync.rst_sync_n),
    .soft_rst    (soft_rst),
    .cas_lag     (cfg.lag),
    .early_frame (early_frame),
    .part_frame  (part.valid && part.frame),
    .aligned     (u_rx.aligned_q),
    .check_valid (u_rx.check_valid_q),
    .check_marker(u_rx.check_marker_q),
    .check_recent(u_rx.check_recent_q),
    .check_since (u_rx.check_since_q),
    .ahead       (u_rx.check_ahead_q),
    .learn       (u_rx.learn),
    .write       (write),
    .write_key   (write_key),
    .read_key    (read_key),
    .read_hit    (read_hit),
    .local_valid (local_valid),
    .local_frame (local_frame),
    .late        (stat.late),
    .index_err   (stat.index_err),
    .marker_lost (stat.marker_lost),
    .align_done  (stat.align_done)
);

// Bound in ndb_cascade, which only ndb_top contains, for the upward
// reference to the synchronizer. The checker's own fixed delay of 4 clocks is
// the specification's, so it is not taken from the delay line.
bind ndb_cascade ndb_cascade_delay_chk #(
    .NumBeam(NumBeam)
) u_cascade_delay_chk (
    .clk        (clk),
    .rst_n      (u_delay.rst_n),
    .block_rst_n(u_reset_sync.rst_sync_n),
    .soft_rst   (u_delay.soft_rst),
    .enable     (u_delay.enable),
    .lag        (u_delay.lag),
    .in_valid   (part.valid),
    .in_index   (part.index),
    .in_frame   (part.frame),
    .in_data    (part.data),
    .out_valid  (u_delay.out_valid),
    .out_index  (u_delay.out_index),
    .out_frame  (u_delay.out_frame),
    .out_data   (u_delay.out_data)
);

bind ndb_cascade_elastic ndb_cascade_elastic_chk #(
    .Depth   (Depth),
    .KeyWidth(KeyWidth)
) u_cascade_elastic_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .soft_rst (soft_rst),
    .write    (write),
    .write_key(write_key),
    .read_key (read_key),
    .read_hit (read_hit),
    .full     (full_q)
);

bind ndb_cascade_records ndb_cascade_records_chk #(
    .FifoDepth(FifoDepth)
) u_cascade_records_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .block_rst_n  (u_reset_sync.rst_sync_n),
    .soft_rst     (soft_rst),
    .role         (role),
    .timeout_merge(timeout_merge),
    .out_valid    (out_valid),
    .out_rec      (out_rec),
    .ret_out_valid(ret_out_valid),
    .ret_out_rec  (ret_out_rec),
    .merged_valid (merged_valid),
    .merged_ready (merged_ready),
    .merged       (merged),
    .decided_valid(decided_valid),
    .update_valid (update_valid),
    .received     (u_ret.received_q),
    .own_fill     (own_fill),
    .up_fill      (up_fill),
    .own_valid    (u_merge.own_valid),
    .up_valid     (u_merge.up_valid),
    .own_fault    (u_merge.own_head.fault),
    .up_fault     (u_merge.up_head.fault),
    .own_age      (u_merge.own_age),
    .up_age       (u_merge.up_age),
    .own_pop      (u_merge.own_pop),
    .up_pop       (u_merge.up_pop),
    .out_free     (u_merge.out_free),
    .popped       (u_merge.pair || u_merge.own_alone || u_merge.up_alone),
    .popped_snap  (u_merge.merged.snap),
    .popped_beam  (u_merge.merged.beam),
    .last_valid   (u_merge.last_valid_q),
    .last_snap    (u_merge.last_snap_q),
    .last_beam    (u_merge.last_beam_q)
);
