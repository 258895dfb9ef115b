// Held passes of a cascade role and their update records
//
// Each beam holds the key of its latest pass, from the pass start until its
// update record is applied, released or given up. The beam's next pass waits
// meanwhile, so that every pass record shows the updates of all earlier ones.
// Other records hold nothing, and their update records find no key. An update
// record with the held key
// waits for its apply index A, and in the clock whose index is A we start the
// write-back and the held commit, or release the key. A trip acts at A whether
// or not a key is held. We compare A with the index of the next clock and
// register every action, so it shows in the clock of A.
//
// A trip keeps the keys of passes that started up to the clock of A from being
// registered, and counts an update only when it discards a pass whose record
// has left.
module ndb_adapt_hold
  import ndb_pkg::*;
  import ndb_cascade_pkg::*;
#(
    parameter int unsigned NumBeam = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic   [15:0] hold_timeout,
    input index_t        index,

    // A pass started, and the clock its record left
    input logic        hold_valid,
    input logic [ 1:0] hold_beam,
    input logic [27:0] hold_snap,
    input logic        pass_end,
    input logic [ 1:0] pass_end_beam,

    // Update records
    input logic    rec_update_valid,
    input update_t rec_update,
    input index_t  rec_update_apply,
    input logic    rec_update_late,

    // Write-back of a real update, in the clock of A
    output logic                  wb_valid,
    output logic    [        1:0] wb_beam,
    output cplx24_t               wb_gain,
    output logic    [        5:0] wb_exp,
    output logic    [        4:0] wb_leak,
    output logic    [NumBeam-1:0] commit_write,
    output logic    [NumBeam-1:0] trip_valid,
    output logic    [NumBeam-1:0] trip_counted,
    output logic    [NumBeam-1:0] release_pass,
    output logic    [NumBeam-1:0] applied,

    output logic late_update,
    output logic hold_expired
);

  typedef struct packed {
    logic is_void;
    logic commit;
    logic [4:0] leak;
    logic [5:0] shift;
    logic signed [GainWidth-1:0] g_re;
    logic signed [GainWidth-1:0] g_im;
  } action_t;

  logic    [NumBeam-1:0]       held;
  logic    [NumBeam-1:0][27:0] held_snap;
  logic    [NumBeam-1:0]       answered;
  logic    [NumBeam-1:0]       timer_run;
  logic    [NumBeam-1:0][15:0] timer;

  logic    [NumBeam-1:0]       pend;
  index_t  [NumBeam-1:0]       pend_apply;
  action_t [NumBeam-1:0]       pend_action;

  logic    [NumBeam-1:0]       trip_pend;
  index_t  [NumBeam-1:0]       trip_apply;

  // Trips of the last two clocks, and what the trip found held
  logic    [NumBeam-1:0]       trip_recent;
  logic    [NumBeam-1:0]       trip_held;
  logic    [NumBeam-1:0]       trip_ended;

  // Passes given up, one count pulse per clock
  localparam int unsigned ExpiredWidth = $clog2(NumBeam + 1) + 1;
  logic [ExpiredWidth-1:0] expired_wait;

  assign hold_expired = expired_wait != '0;

  // Index of the next clock
  index_t index_ahead;

  always_ff @(posedge clk) begin
    index_ahead <= index + IndexWidth'(4);
  end

  action_t rec_action;
  assign rec_action = '{
          is_void: rec_update.is_void,
          commit: rec_update.commit,
          leak: rec_update.leak,
          shift: rec_update.shift,
          g_re: rec_update.g_re,
          g_im: rec_update.g_im
      };

  logic rec_now;
  assign rec_now = rec_update_apply == index_ahead;

  // What each beam does in this clock, registered below
  logic    [NumBeam-1:0] fire;
  action_t [NumBeam-1:0] fire_action;
  logic    [NumBeam-1:0] trip_fire;
  logic    [NumBeam-1:0] late_release;
  logic    [NumBeam-1:0] give_up;
  logic    [NumBeam-1:0] hold_blocked;

  always_comb begin
    for (int beam = 0; beam < NumBeam; beam++) begin
      logic hit;
      logic key_match;
      hit = rec_update_valid && rec_update.beam == 2'(beam);
      key_match = hit && held[beam] && held_snap[beam] == rec_update.snap;

      fire[beam] = pend[beam] && pend_apply[beam] == index_ahead;
      fire_action[beam] = pend_action[beam];
      if (key_match && !rec_update_late && !rec_update.trip && rec_now) begin
        fire[beam] = 1'b1;
        fire_action[beam] = rec_action;
      end

      trip_fire[beam] = (trip_pend[beam] && trip_apply[beam] == index_ahead)
          || (hit && rec_update.trip && (rec_update_late || rec_now));

      late_release[beam] = key_match && rec_update_late && !rec_update.trip;

      give_up[beam] = held[beam] && !answered[beam] && timer_run[beam]
          && timer[beam] == hold_timeout && !key_match;

      // A key registered from the clock before A to the clock after it
      // belongs to a pass that started by the clock of A
      hold_blocked[beam] = trip_fire[beam] || trip_valid[beam] || trip_recent[beam];
    end
  end

  // A pass whose record left before the clock of A is held and discarded, and
  // counts. A record that leaves in the clock of A is abandoned.
  always_comb begin
    for (int beam = 0; beam < NumBeam; beam++) begin
      trip_counted[beam] = trip_ended[beam]
          || (trip_held[beam] && pass_end && pass_end_beam == 2'(beam));
    end
  end

  // Per-beam state
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held      <= '0;
      answered  <= '0;
      timer_run <= '0;
      pend      <= '0;
      trip_pend <= '0;
    end else begin
      for (int beam = 0; beam < NumBeam; beam++) begin
        logic hit;
        logic key_match;
        hit = rec_update_valid && rec_update.beam == 2'(beam);
        key_match = hit && held[beam] && held_snap[beam] == rec_update.snap;

        if (timer_run[beam] && timer[beam] != '1) begin
          timer[beam] <= timer[beam] + 1'b1;
        end
        if (pass_end && pass_end_beam == 2'(beam)) begin
          timer_run[beam] <= 1'b1;
          timer[beam]     <= '0;
        end

        // Records on time wait for their apply index
        if (hit && !rec_update_late && !rec_now) begin
          if (rec_update.trip) begin
            trip_pend[beam]  <= 1'b1;
            trip_apply[beam] <= rec_update_apply;
          end else if (key_match) begin
            pend[beam]        <= 1'b1;
            pend_apply[beam]  <= rec_update_apply;
            pend_action[beam] <= rec_action;
          end
        end
        if (key_match) begin
          answered[beam] <= 1'b1;
        end

        if (fire[beam] || late_release[beam] || give_up[beam]) begin
          held[beam]      <= 1'b0;
          pend[beam]      <= 1'b0;
          timer_run[beam] <= 1'b0;
        end

        if (trip_fire[beam]) begin
          held[beam]      <= 1'b0;
          pend[beam]      <= 1'b0;
          trip_pend[beam] <= 1'b0;
          timer_run[beam] <= 1'b0;
        end

        if (hold_valid && hold_beam == 2'(beam) && !hold_blocked[beam]) begin
          held[beam]      <= 1'b1;
          held_snap[beam] <= hold_snap;
          answered[beam]  <= 1'b0;
          timer_run[beam] <= 1'b0;
          pend[beam]      <= 1'b0;
        end
      end
    end
  end

  // Actions in the clock of A. Records carry distinct apply indices, so at
  // most one real update starts in a clock.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wb_valid     <= 1'b0;
      commit_write <= '0;
      trip_valid   <= '0;
      trip_recent  <= '0;
      trip_held    <= '0;
      trip_ended   <= '0;
      release_pass <= '0;
      applied      <= '0;
      late_update  <= 1'b0;
      expired_wait <= '0;
    end else begin
      wb_valid <= 1'b0;
      commit_write <= '0;
      release_pass <= '0;
      applied <= '0;
      trip_valid <= trip_fire;
      trip_recent <= trip_valid;
      for (int beam = 0; beam < NumBeam; beam++) begin
        trip_held[beam] <= trip_fire[beam] && held[beam];
        trip_ended[beam] <= trip_fire[beam] && held[beam]
            && (timer_run[beam] || (pass_end && pass_end_beam == 2'(beam)));
      end
      late_update <= rec_update_valid && rec_update_late;
      expired_wait <= expired_wait + ExpiredWidth'($countones(
          give_up
      )) - ExpiredWidth'(expired_wait != '0);
      for (int beam = 0; beam < NumBeam; beam++) begin
        if (fire[beam] && !trip_fire[beam]) begin
          if (fire_action[beam].is_void) begin
            release_pass[beam] <= 1'b1;
          end else begin
            wb_valid           <= 1'b1;
            commit_write[beam] <= fire_action[beam].commit;
            applied[beam]      <= 1'b1;
          end
        end
        if (late_release[beam] || give_up[beam]) begin
          release_pass[beam] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int beam = NumBeam - 1; beam >= 0; beam--) begin
      if (fire[beam]) begin
        wb_beam    <= 2'(beam);
        wb_gain.re <= fire_action[beam].g_re;
        wb_gain.im <= fire_action[beam].g_im;
        wb_exp     <= fire_action[beam].shift;
        wb_leak    <= fire_action[beam].leak;
      end
    end
  end

endmodule
