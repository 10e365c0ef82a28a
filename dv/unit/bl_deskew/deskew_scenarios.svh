// Scenarios of tb_deskew, one per test name

// Every enabled path valid in every row since the last clear
function automatic bit all_valid(input logic [NUM_PATHS-1:0] set);
  for (int p = 0; p < NUM_PATHS; p++) begin
    if (set[p] && invalid_rows[p] != 0) return 1'b0;
  end
  return 1'b1;
endfunction

function automatic logic [NUM_PATHS-1:0] all_paths();
  return '1;
endfunction

// Random skews inside the window on every path, checked word by word
task automatic run_random();
  int span;
  int latest;
  int fixed_words;
  span = skew_limit() - 8;
  rate_num = 15;
  rate_den = 16;
  members = all_paths();
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 10 + ($urandom % (span * 16 / 15));
  start(all_paths());
  wait_aligned(40);
  frames(1);
  clear_counts();
  frames(6);
  expect_true(all_valid(all_paths()), "a path was invalid with every skew inside the window");
  expect_true(rows > 5 * FRAME_WORDS, "too few rows");
  // Fixed latency on the same lines after a realignment, with the latency
  // that puts the latest path just inside the window
  latest = 0;
  for (int p = 0; p < NUM_PATHS; p++) if (delay[p] > latest) latest = delay[p];
  fixed_words = (latest - delay[NUM_PATHS-1]) * 15 / 16 + guard_used() + 8;
  cfg.deskew_fixed = 1'b1;
  cfg.ref_member = 3'(NUM_PATHS - 1);
  cfg.lat_frames = 8'(fixed_words / FRAME_WORDS);
  cfg.lat_words = 12'(fixed_words % FRAME_WORDS);
  realign_command();
  wait_aligned(40);
  frames(1);
  clear_counts();
  frames(4);
  expect_true(all_valid(all_paths()), "a path was invalid in fixed latency");
  $display("random skews: rows %0d, realignments %0d", rows, realigns);
endtask

// Skew sweep of the last path against the others, to the limit and one past
task automatic run_window();
  int limit;
  int skews [6];
  int late;
  limit   = skew_limit();
  skews   = '{0, limit / 3, limit - 1, limit, limit + 1, limit + 40};
  members = all_paths();
  start(all_paths());
  foreach (skews[i]) begin
    tx_on = 1'b0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      line_down(p);
      line_restore(p, 20);
      line_up[p] = 1'b1;
    end
    delay[NUM_PATHS-1] = 20 + skews[i];
    reset_receive();
    tx_on = 1'b1;
    wait_aligned(40);
    frames(1);
    clear_counts();
    frames(3);
    late = NUM_PATHS - 1;
    if (skews[i] <= limit) begin
      expect_true(all_valid(all_paths()), $sformatf("skew %0d inside the limit lost words", skews[i]
                  ));
      for (int p = 0; p < NUM_PATHS; p++)
      expect_true(oor_events[p] == 0, $sformatf("alarm at skew %0d", skews[i]));
    end else begin
      int alarms;
      alarms = 0;
      for (int p = 0; p < NUM_PATHS; p++) alarms += (oor_events[p] != 0);
      expect_true(alarms != 0, $sformatf("no alarm at skew %0d past the limit", skews[i]));
      for (int p = 0; p < NUM_PATHS; p++) begin
        if (oor_events[p] != 0)
          expect_true(valid_words[p] == 0, $sformatf("alarmed path %0d still valid", p));
      end
    end
    $display("skew %0d (limit %0d): valid words %0d/%0d, alarms %0d/%0d", skews[i], limit,
             valid_words[0], valid_words[late], oor_events[0], oor_events[late]);
  end
endtask

// A standby path later than every member is slewed in without a loss
task automatic run_late_standby();
  int standby;
  int extra;
  int lat_before;
  int slew_frames;
  standby = NUM_PATHS - 1;
  extra = skew_limit() / 2;
  members = all_paths();
  members[standby] = 1'b0;
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 10 + 3 * p;
  delay[standby] = 10;
  line_down(standby);
  start(all_paths());
  wait_aligned(40);
  frames(1);
  lat_before = latency;
  clear_counts();
  track_latency = 1'b1;
  line_restore(standby, 10 + 3 * (NUM_PATHS - 2) + extra);
  // Summed into an int first, because Verilator 5.052 reads the struct field too wide when
  // the sum goes straight to the real argument.
  slew_frames = 2 + (extra * (cfg.slew_rows + 2) + FRAME_WORDS - 1) / FRAME_WORDS;
  frames(slew_frames);
  expect_true(all_valid(members), "a member lost words while the latency slewed");
  expect_true(in_window[standby], "the standby path never came into the window");
  expect_true(oor_events[standby] == 0, "the standby path was alarmed");
  expect_true(latency >= lat_before + extra - 4, "the latency did not grow by the standby's lag");
  clear_counts();
  frames(2);
  expect_true(all_valid(all_paths()), "the standby path is not valid after the slew");
  $display("late standby: latency %0d -> %0d cycles for %0d words", lat_before, latency, extra);
endtask

// Fixed latency: an earlier path comes in without disabling any member
task automatic run_early_fixed();
  int latency_words;
  int early;
  int room;
  int base;
  early = NUM_PATHS - 1;
  latency_words = DESKEW_WORDS / 2;
  room = DESKEW_WORDS - guard_used() - latency_words;
  base = room + 50;
  cfg.deskew_fixed = 1'b1;
  cfg.ref_member = 3'd0;
  cfg.lat_frames = 8'(latency_words / FRAME_WORDS);
  cfg.lat_words = 12'(latency_words % FRAME_WORDS);
  members = all_paths();
  members[early] = 1'b0;
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = base;
  line_down(early);
  start(all_paths());
  wait_aligned(40);
  // Earlier than the reference by half the room on that side
  line_restore(early, base - room / 2);
  // R reaches the first word the early path holds after its lead.
  frames(4 + DESKEW_WORDS / FRAME_WORDS);
  clear_counts();
  frames(3);
  expect_true(all_valid(all_paths()), "the early path or a member lost words");
  expect_true(in_window[early], "the early path is outside the window");
  // Earlier by more than the room on that side: only that path is alarmed
  line_down(early);
  line_restore(early, base - room - 8);
  frames(4);
  clear_counts();
  frames(3);
  expect_true(all_valid(members), "a member lost words beside an early path");
  expect_true(oor_events[early] != 0 && valid_words[early] == 0 && !in_window[early],
              "the path past the window was not alarmed and disabled");
endtask

// Far-end transmit restart: the sequence jumps while the paths relock one by one
task automatic run_far_restart();
  int skew_words;
  skew_words = skew_limit() / 2;
  members = all_paths();
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 10 + skew_words * p / NUM_PATHS;
  start(all_paths());
  wait_aligned(40);
  frames(2);
  realigns = 0;
  restart_seq = tx_seq + 16'd20000;
  restart_pending = 1'b1;
  frames(6 + 2 * DESKEW_WORDS / FRAME_WORDS);
  expect_true(realigns != 0, "no realignment after the sequence jump");
  expect_true(aligned, "not aligned again after the far-end restart");
  clear_counts();
  frames(3);
  expect_true(all_valid(all_paths()), "paths not valid after the far-end restart");
endtask

// Twenty line outages; the reference comes back late in some and stays away
// in others, where a realign command places R from another path's offset
task automatic run_relock20();
  int ref_path;
  int keeper;
  int lat_first;
  int align_frames;
  int worst_align;
  logic [NUM_PATHS-1:0] keeper_only;
  logic [NUM_PATHS-1:0] ref_only;
  ref_path = (NUM_PATHS > 1) ? 1 : 0;
  keeper = (NUM_PATHS > 2) ? 2 : 0;
  keeper_only = '0;
  keeper_only[keeper] = 1'b1;
  ref_only = '0;
  ref_only[ref_path] = 1'b1;
  cfg.deskew_fixed = 1'b1;
  cfg.ref_member = 3'(ref_path);
  cfg.lat_frames = 8'((DESKEW_WORDS / 2) / FRAME_WORDS);
  cfg.lat_words = 12'((DESKEW_WORDS / 2) % FRAME_WORDS + 5);
  members = all_paths();
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 30 + (skew_limit() / 4) * p / NUM_PATHS;
  start(all_paths());
  wait_aligned(40);
  frames(1);
  track_latency = 1'b0;
  frames(0.5);
  lat_first   = latency;
  worst_align = 0;
  for (int i = 0; i < 20; i++) begin
    bit ref_missing;
    bit ref_late;
    ref_missing = (i % 5 == 3) && (keeper != ref_path);
    ref_late = (i % 5 == 1);
    if (ref_missing) begin
      // Every path but the keeper goes down; R runs on the keeper's offset.
      outage(~keeper_only, '0);
      realign_command();
      wait_aligned(20);
      for (int p = 0; p < NUM_PATHS; p++) line_up[p] = 1'b1;
      frames(4);
    end else begin
      outage(all_paths(), ref_late ? ~ref_only : all_paths());
      if (ref_late) begin
        frames(4);
        line_up[ref_path] = 1'b1;
      end
      wait_aligned(60);
      align_frames = (aligned_cycle - last_lock_cycle) * rate_num / rate_den / FRAME_WORDS;
      if (align_frames > worst_align) worst_align = align_frames;
      expect_true(
          aligned_cycle - last_lock_cycle <= 4 * FRAME_WORDS * rate_den / rate_num, $sformatf(
          "relock %0d aligned %0d cycles after the last lock", i, aligned_cycle - last_lock_cycle));
      frames(2);
    end
    expect_true(latency >= lat_first - 1 && latency <= lat_first + 1, $sformatf(
                "relock %0d: latency %0d cycles, first %0d", i, latency, lat_first));
    $display("relock %0d%s: latency %0d cycles", i,
             ref_missing ? " (reference away)" : ref_late ? " (reference late)" : "", latency);
  end
  $display("worst alignment after the last lock: %0d frames", worst_align);
endtask

// Restart of the receive side alone with 8 us of skew at one word per cycle
task automatic run_restart_bound();
  int skew_words;
  int figure;
  skew_words = 3600;
  if (skew_words > skew_limit()) skew_words = skew_limit();
  members = all_paths();
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 10 + skew_words * p / (NUM_PATHS - 1);
  start(all_paths());
  wait_aligned(40);
  frames(2);
  reset_receive();
  wait_aligned(40);
  figure = (aligned_cycle - last_lock_cycle) * 100 / FRAME_WORDS;
  $display("receive restart at %0d words of skew: aligned %0d.%02d frames after the last lock",
           skew_words, figure / 100, figure % 100);
  expect_true(figure <= 600, "alignment after a receive restart beyond the stated bound");
  frames(1);
  clear_counts();
  frames(3);
  expect_true(all_valid(all_paths()), "paths not valid after the receive restart");
endtask

// A standby path so late that a member would leave the window is refused
task automatic run_late_standby_refused();
  int standby;
  int lat_before;
  standby = NUM_PATHS - 1;
  members = all_paths();
  members[standby] = 1'b0;
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 10 + (skew_limit() / 2) * p / (NUM_PATHS - 1);
  delay[standby] = 10;
  line_down(standby);
  start(all_paths());
  wait_aligned(40);
  frames(1);
  lat_before = latency;
  clear_counts();
  line_restore(standby, 10 + skew_limit() + 40);
  frames(6 + (skew_limit() + 60) / FRAME_WORDS);
  expect_true(all_valid(members), "a member lost words");
  expect_true(oor_events[standby] != 0, "the late standby path was not alarmed");
  expect_true(!in_window[standby] && valid_words[standby] == 0, "the late standby path is in use");
  expect_true(latency == lat_before, $sformatf("latency moved from %0d to %0d", lat_before, latency
              ));
endtask

// A member relocks later than R plus the guard: R holds at once
task automatic run_late_member();
  int late;
  int extra;
  int lat_before;
  late = NUM_PATHS - 1;
  extra = skew_limit() / 3;
  members = all_paths();
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 10 + 2 * p;
  start(all_paths());
  wait_aligned(40);
  frames(1);
  lat_before = latency;
  line_down(late);
  frames(1);
  clear_counts();
  line_restore(late, delay[late] + extra);
  frames(6 + 3 * (extra + FRAME_WORDS - 1) / FRAME_WORDS);
  for (int p = 0; p < NUM_PATHS; p++) begin
    if (p != late) expect_true(invalid_rows[p] == 0, $sformatf("member %0d lost words", p));
  end
  expect_true(latency >= lat_before + extra - 2 * guard_used(),
              "R did not hold for the late member");
  clear_counts();
  frames(2);
  expect_true(all_valid(all_paths()), "the late member is not valid after the hold");
  expect_true(oor_events[late] == 0, "the late member was alarmed");
  $display("late member: latency %0d -> %0d cycles for %0d words", lat_before, latency, extra);
endtask

// Minimum latency: the latest member 100 words inside the limit falls late by
// PUSH words, by a pause without loss or by a relock. R may hold for it only
// while the earliest member stays inside, so the earliest keeps every word,
// and the late member ends up alarmed exactly when it is past the limit. A
// dark member is alarmed once the hold runs out of room, so the relock is
// only judged after it.
task automatic run_hold_room(input bit relock);
  int late;
  int push;
  int lat_before;
  bit past;
  late = NUM_PATHS - 1;
  push = 101;
  void'($value$plusargs("PUSH=%d", push));
  past = (push > 100);
  members = all_paths();
  // a watchdog longer than the pause and than the hold the window allows
  cfg.los_cycles = 10'd400;
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 20 + (skew_limit() - 100) * p / (NUM_PATHS - 1);
  start(all_paths());
  wait_aligned(40);
  frames(2);
  clear_counts();
  expect_true(all_valid(all_paths()), "a path was invalid before the push");
  lat_before = latency;
  if (relock) begin
    line_down(late);
    line_restore(late, delay[late] + push);
  end else begin
    delay[late] += push;
  end
  cycles(delay[late]);
  frames(8);
  for (int p = 0; p < NUM_PATHS; p++) begin
    if (p != late) begin
      expect_true(invalid_rows[p] == 0, $sformatf("member %0d lost %0d words", p, invalid_rows[p]));
      expect_true(oor_events[p] == 0, $sformatf("member %0d was alarmed", p));
      expect_true(in_window[p], $sformatf("member %0d is outside the window", p));
    end
  end
  if (past) begin
    expect_true(oor_events[late] != 0, "the member past the limit was not alarmed");
    expect_true(!in_window[late], "the member past the limit shows inside");
  end else if (!relock) begin
    expect_true(oor_events[late] == 0, "the member inside the limit was alarmed");
  end
  clear_counts();
  frames(2);
  if (past) begin
    expect_true(valid_words[late] == 0, "the member past the limit is still valid");
    expect_true(all_valid(all_paths() & ~(1 << late)), "another member lost words after the push");
  end else begin
    expect_true(all_valid(all_paths()), "a member inside the limit lost words after the push");
    expect_true(oor_events[late] == 0, "the member inside the limit is still alarmed");
  end
  $display("hold room: push %0d, latency %0d -> %0d cycles, alarms of the late member %0d", push,
           lat_before, latency, oor_events[late]);
endtask

// Fixed latency: the offset of a path that locks while R runs is stored
task automatic run_offset_on_lock();
  int newcomer;
  int lat_first;
  newcomer = NUM_PATHS - 1;
  cfg.deskew_fixed = 1'b1;
  cfg.ref_member = 3'd0;
  cfg.lat_frames = 8'((DESKEW_WORDS / 2) / FRAME_WORDS);
  cfg.lat_words = 12'((DESKEW_WORDS / 2) % FRAME_WORDS);
  members = all_paths();
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 40 + 5 * p;
  line_down(newcomer);
  start(all_paths());
  wait_aligned(40);
  frames(1);
  lat_first = latency;
  // The newcomer locks while R runs, then every other path goes away.
  line_restore(newcomer, delay[newcomer]);
  frames(5);
  for (int p = 0; p < NUM_PATHS; p++) if (p != newcomer) line_down(p);
  realigns = 0;
  frames(4);
  expect_true(realigns == 0, "R was realigned although the newcomer had an offset");
  expect_true(latency >= lat_first - 1 && latency <= lat_first + 1, $sformatf(
              "latency %0d paced by the newcomer, %0d before", latency, lat_first));
  realign_command();
  wait_aligned(20);
  frames(2);
  expect_true(latency >= lat_first - 1 && latency <= lat_first + 1, $sformatf(
              "latency %0d after a realignment from the offset, %0d before", latency, lat_first));
  clear_counts();
  frames(2);
  expect_true(invalid_rows[newcomer] == 0, "the newcomer lost words");
endtask

// The most delayed path leaves: the latency slews down without a loss
task automatic run_slew_down();
  int latest;
  int extra;
  int lat_before;
  int lat_mid;
  int slew_cycles;
  int margin_low;
  int margin_high;
  latest = NUM_PATHS - 1;
  extra = skew_limit() / 4;
  rate_num = 15;
  rate_den = 16;
  members = all_paths();
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 10 + p;
  delay[latest] = 10 + extra;
  start(all_paths());
  wait_aligned(40);
  frames(1);
  lat_before = latency;
  members[latest] = 1'b0;
  cfg.rx_path_enable[latest] = 1'b0;
  clear_counts();
  // One row in slew_rows rows: about extra x slew_rows rows to come down
  slew_cycles = extra * int'(cfg.slew_rows) * rate_den / rate_num;
  cycles(slew_cycles / 2);
  lat_mid = latency;
  expect_true((lat_before - lat_mid) * rate_num / rate_den <= extra / 2 + 4, $sformatf(
              "latency fell from %0d to %0d cycles, faster than one row in %0d",
              lat_before,
              lat_mid,
              cfg.slew_rows
              ));
  expect_true(lat_mid < lat_before - extra / 16, "the latency is not coming down");
  // The extra row needs a free read slot as well, so the slew can be slower
  // than the bound; wait until it settles.
  for (int i = 0; i < 12 && (latency * rate_num / rate_den > 40 + 2 * guard_used()); i++)
    cycles(slew_cycles / 2);
  expect_true(all_valid(members), "a member lost words while the latency fell");
  expect_true(latency * rate_num / rate_den <= 40 + 2 * guard_used(), $sformatf(
              "latency %0d did not come down from %0d", latency, lat_before));
  // The slew stops while the latest member still has the guard plus eight
  // spare words. One more row may be read at that point, and a row leaves
  // three cycles after its read, which the margin to the row out includes.
  margin_low = 1 << 30;
  margin_high = -(1 << 30);
  repeat (2 * FRAME_WORDS) begin
    @(posedge clk);
    if (row_valid) begin
      int closest;
      closest = 1 << 30;
      for (int p = 0; p < NUM_PATHS; p++)
        if (members[p] && row_margin(p) < closest) closest = row_margin(p);
      if (closest < margin_low) margin_low = closest;
      if (closest > margin_high) margin_high = closest;
    end
  end
  $display("slew down: latest member's margin to the row out %0d to %0d words", margin_low,
           margin_high);
  expect_true(margin_low >= guard_used() + 8 - 2, $sformatf(
              "the slew went on below the guard plus eight words (margin %0d)", margin_low));
  expect_true(margin_high <= guard_used() + 8 + 8, $sformatf(
              "the slew stopped early (margin %0d)", margin_high));
  $display("slew down: latency %0d -> %0d -> %0d cycles for %0d words", lat_before, lat_mid,
           latency, extra);
endtask

// Fixed latency at both edges of the window, word exact
task automatic run_window_edge();
  int late;
  int top;
  late = NUM_PATHS - 1;
  top = DESKEW_WORDS - guard_used();
  // Both at the edges, then the reference one past the far edge (the last
  // path one inside the near one), then the last path one past the near edge
  cfg.deskew_fixed = 1'b1;
  cfg.ref_member = 3'd0;
  members = all_paths();
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 20;
  start(all_paths());
  for (int i = 0; i < 3; i++) begin
    int latency_words;
    int lag;
    latency_words = (i == 1) ? top + 1 : top;
    lag = (i == 2) ? top - guard_used() + 1 : top - guard_used();
    cfg.lat_frames = 8'(latency_words / FRAME_WORDS);
    cfg.lat_words = 12'(latency_words % FRAME_WORDS);
    tx_on = 1'b0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      line_down(p);
      line_restore(p, 20);
      line_up[p] = 1'b1;
    end
    delay[late] = 20 + lag;
    reset_receive();
    tx_on = 1'b1;
    wait_aligned(40);
    frames(2);
    clear_counts();
    frames(3);
    case (i)
      0: begin
        expect_true(all_valid(all_paths()), "a path at a window edge lost words");
        for (int p = 0; p < NUM_PATHS; p++)
        expect_true(oor_events[p] == 0 && in_window[p], $sformatf(
                    "path %0d alarmed or out of the window at the edges", p));
      end
      1: begin
        expect_true(oor_events[0] != 0 && valid_words[0] == 0 && !in_window[0],
                    "the reference one word past the far edge was not alarmed and invalid");
        expect_true(oor_events[late] == 0 && in_window[late],
                    "the last path one word inside the near edge was alarmed");
      end
      default: begin
        expect_true(oor_events[late] != 0 && valid_words[late] == 0 && !in_window[late],
                    "the last path one word past the near edge was not alarmed and invalid");
        expect_true(oor_events[0] == 0 && in_window[0] && valid_words[0] != 0,
                    "the reference at the far edge was alarmed or invalid");
      end
    endcase
    $display("latency %0d, last path %0d later: valid words %0d/%0d, alarms %0d/%0d",
             latency_words, lag, valid_words[0], valid_words[late], oor_events[0],
             oor_events[late]);
  end
endtask

// SKEW of every path against the most advanced locked one, with one path
// down and then back, and with the earliest path in the middle of the bus
task automatic run_skew_readout();
  int away;
  int earliest;
  rate_num = 15;
  rate_den = 16;
  members  = all_paths();
  earliest = NUM_PATHS / 2;
  away     = 0;
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 10 + 97 * ((p + NUM_PATHS - earliest) % NUM_PATHS);
  line_down(away);
  start(all_paths());
  wait_aligned(40);
  frames(2);
  repeat (40) begin
    cycles(101);
    check_skew("path down");
  end
  line_restore(away, 10 + 53);
  frames(4);
  repeat (40) begin
    cycles(101);
    check_skew("all paths up");
  end
  expect_true(locked == all_paths(), "a path is not locked");
  // Nearly equal delays: after each placement R waits ahead of every path,
  // and the readout must still name the earliest path
  for (int p = 0; p < NUM_PATHS; p++) begin
    line_down(p);
    line_restore(p, 10 + 3 * ((p + NUM_PATHS - earliest) % NUM_PATHS));
  end
  wait_aligned(40);
  frames(4);
  repeat (6) begin
    realign_command();
    repeat (3 * FRAME_WORDS / 37) begin
      cycles(37);
      check_skew("after a placement");
    end
  end
  $display("skew readout: %0d checks, path %0d reads %0d", skew_checks, away, skew[away]);
endtask

// A member far ahead of the window is out of range and must not count as an
// active member, so a late standby is still slewed in.
task automatic run_active_members();
  int early;
  int standby;
  int others;
  int extra;
  int slew_frames;
  early   = 0;
  standby = NUM_PATHS - 1;
  others  = 10 + skew_limit() + 100;
  extra   = skew_limit() / 2;
  if (NUM_PATHS < 3) fail("needs three paths");
  members = all_paths();
  members[standby] = 1'b0;
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = others;
  delay[early] = 10;
  line_down(standby);
  start(all_paths());
  wait_aligned(40);
  frames(2);
  expect_true(!in_window[early] && oor_events[early] != 0,
              "the member ahead of the window is not out of range");
  clear_counts();
  line_restore(standby, others + extra);
  // Summed into an int first, as in the late-standby test, because Verilator
  // 5.052 reads cfg.slew_rows too wide when the sum goes straight to a real.
  slew_frames = 4 + (extra * (cfg.slew_rows + 2) + FRAME_WORDS - 1) / FRAME_WORDS;
  frames(slew_frames);
  expect_true(in_window[standby], "the standby path was held back by an inactive member");
  expect_true(oor_events[standby] == 0, "the standby path was alarmed");
  for (int p = 1; p < standby; p++)
  expect_true(invalid_rows[p] == 0, $sformatf("member %0d lost words", p));
  expect_true(valid_words[early] == 0, "the member ahead of the window was valid");
  clear_counts();
  frames(2);
  expect_true(invalid_rows[standby] == 0, "the standby path is not valid after the slew");
endtask

// Short pauses in the middle of a frame, no word lost. Path 1 sits about 140
// words ahead of R, so R reaches the start of its provisional run before the
// next word 0. Path 2 is the earliest path and pauses twice, two frames apart.
// Its runs are confirmed before R gets there, and the words before each pause
// stay valid. In fixed latency and with parity in force R reads path 1's
// provisional words before the word 0 and they leave invalid. In minimum
// latency without parity R waits for the word 0 instead: nothing is invalid,
// and the latency grows by the rest of path 1's frame less its margin.
localparam int GAP_FIXED = 0;
localparam int GAP_PARITY = 1;
localparam int GAP_HOLD = 2;

task automatic run_gap_confirm(input int mode);
  int lat_before;
  real margin;
  real expected;
  rate_num = 15;
  rate_den = 16;
  members  = all_paths();
  delay[0] = 3010;
  delay[1] = 2880;
  delay[2] = 10;
  delay[3] = 2970;
  if (mode == GAP_FIXED) begin
    // Path 0 is the latest path, so L = guard puts R where minimum latency would
    cfg.deskew_fixed = 1'b1;
    cfg.ref_member = 3'd0;
    cfg.lat_words = 12'(guard_used());
  end else if (mode == GAP_PARITY) begin
    members[3] = 1'b0;
    parity.valid = 1'b1;
    parity.idx = 3'd3;
  end
  start(all_paths());
  wait_aligned(40);
  frames(1);
  clear_counts();
  lat_before = latency;
  latency_max = 0;
  track_latency = 1'b1;
  // Path 1 pauses between the words of a pair, path 2 before a pair
  arm_pause(1, {tx_seq + 16'd2, WORD_W'(FRAME_WORDS / 2 + 1)}, 12, 0);
  arm_pause(2, {tx_seq + 16'd3, WORD_W'(FRAME_WORDS / 2)}, 12, 0);
  // A second pause extends the kept range of path 2 over the first
  arm_pause(2, {tx_seq + 16'd5, WORD_W'(FRAME_WORDS / 4 + 1)}, 12, 0);
  frames(14);
  track_latency = 1'b0;
  for (int p = 1; p <= 2; p++) begin
    expect_true(confirm_time[p][0] >= 0, $sformatf("path %0d never saw its next word 0", p));
    expect_true(gap_bad[p] == 0, $sformatf("path %0d: %0d provisional words misjudged", p,
                                           gap_bad[p]));
    expect_true(old_invalid[p] == 0 && old_valid[p] > 0,
                $sformatf("path %0d: %0d words before the pause invalid", p, old_invalid[p]));
    expect_true(late_valid[p] > 0, $sformatf("path %0d: no confirmed word valid", p));
  end
  expect_true(confirm_time[2][1] >= 0, "path 2 never saw the word 0 after its second pause");
  if (mode == GAP_HOLD) begin
    // R waits at the pause until path 1 has written its next word 0 pair, so
    // the hold is that distance less path 1's margin, taken from the delays.
    // The line drains the pause's backlog meanwhile, which takes up to 12
    // cycles off the hold. The slew down gives the latency back later.
    margin = real'(delay[0] - delay[1]) * rate_num / rate_den + guard_used();
    expected = (FRAME_WORDS / 2 + 3 - margin) * rate_den / rate_num;
    expect_true(early_invalid[1] == 0 && invalid_rows[1] == 0,
                $sformatf("path 1: %0d provisional words read before its word 0", invalid_rows[1]));
    expect_true(latency_max - lat_before >= int'(expected) - 4 &&
                latency_max - lat_before <= int'(expected) + 16, $sformatf(
                "latency grew by %0d cycles for a hold of %0.1f", latency_max - lat_before,
                expected));
  end else begin
    expect_true(early_invalid[1] > 0, "path 1: no provisional word was read before its word 0");
    expect_true(invalid_rows[1] <= early_invalid[1] + 2 * CONFIRM_SLACK,
                $sformatf("path 1: %0d invalid rows for %0d provisional", invalid_rows[1],
                          early_invalid[1]));
    expect_true(latency >= lat_before - 1 && latency <= lat_before + 1,
                $sformatf("latency moved from %0d to %0d cycles", lat_before, latency));
  end
  expect_true(early_invalid[2] == 0 && invalid_rows[2] == 0, "path 2 lost words");
  expect_true(invalid_rows[0] == 0 && invalid_rows[3] == 0, "a path without a pause lost words");
  for (int p = 0; p < NUM_PATHS; p++)
    expect_true(oor_events[p] == 0, $sformatf("path %0d was alarmed", p));
  expect_true(realigns == 0, "realigned");
  $display("pause without loss: path 1 %0d invalid, %0d valid after its word 0; path 2 %0d valid",
           early_invalid[1], late_valid[1], late_valid[2]);
  $display("latency %0d -> %0d cycles, %0d at most", lat_before, latency, latency_max);
endtask

// Minimum latency at r = 1 without parity. The latest member pauses after word
// 200 of a frame for PAUSE cycles and loses LOST words. R holds for it as a
// late member during the pause and then at its provisional run. A run that is
// confirmed loses nothing, and the latency grows by the pause plus the rest
// of the frame. A run that the early word 0 breaks ends the hold there, and
// the member is invalid until its relock. The other members lose nothing.
task automatic run_gap_hold();
  int late;
  int pause;
  int lost;
  int lat_before;
  int rest;
  int grown;
  late = NUM_PATHS - 1;
  pause = 1000;
  lost = 0;
  void'($value$plusargs("PAUSE=%d", pause));
  void'($value$plusargs("LOST=%d", lost));
  cfg.los_cycles = 10'd1023;
  members = all_paths();
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 10 + 2 * p;
  start(all_paths());
  wait_aligned(40);
  frames(2);
  clear_counts();
  lat_before = latency;
  arm_pause(late, {tx_seq + 16'd2, WORD_W'(201)}, pause, lost);
  // R holds at the guard during the pause, then at word 201 up to the end of
  // the next word 0 pair, or up to the early word 0 of a run that lost words.
  // The member's margin was the guard before and is that distance after.
  rest = FRAME_WORDS - 201 + 2 - lost - guard_used();
  while (pause_armed[late][0]) @(posedge clk);
  cycles(pause + rest + delay[late]);
  frames(1);
  grown = latency - lat_before;
  $display("pause of %0d cycles, %0d words lost: latency %0d -> %0d cycles, hold %0d expected",
           pause, lost, lat_before, latency, pause + rest);
  expect_true(grown >= pause + rest - 8 && grown <= pause + rest + 4,
              $sformatf("latency grew by %0d cycles, %0d expected", grown, pause + rest));
  for (int p = 0; p < NUM_PATHS; p++) begin
    if (p != late) expect_true(invalid_rows[p] == 0, $sformatf("member %0d lost words", p));
    expect_true(oor_events[p] == 0, $sformatf("path %0d was alarmed", p));
  end
  expect_true(gap_bad[late] == 0, $sformatf("%0d words after the pause misjudged", gap_bad[late]));
  expect_true(old_invalid[late] == 0, "words before the pause invalid");
  if (lost == 0) begin
    expect_true(invalid_rows[late] == 0, $sformatf("the paused member lost %0d words",
                                                   invalid_rows[late]));
    expect_true(late_valid[late] > FRAME_WORDS / 2, "too few words after the pause checked");
  end else begin
    frames(12);
    expect_true(early_invalid[late] >= 4 * FRAME_WORDS,
                $sformatf("only %0d words after the loss checked", early_invalid[late]));
    clear_counts();
    frames(2);
    expect_true(all_valid(all_paths()), "the member is not valid again after its relock");
  end
  expect_true(realigns == 0, "realigned");
  expect_true(row_errors == 0, "a wrong word was passed as valid");
endtask

// Minimum latency, two members in a 512-word buffer, the latest 380 words
// behind the earliest, so a hold has 100 words of room. The latest pauses for
// 12 cycles after word 200 without losing a word. R holds at its provisional
// run until the earliest member reaches the top of the window, then runs on,
// and the provisional words it reads before the word 0 leave invalid. The
// earliest member loses nothing and no path is alarmed.
task automatic run_gap_hold_room();
  int late;
  int lat_before;
  late = NUM_PATHS - 1;
  members = all_paths();
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 20 + (skew_limit() - 100) * p / (NUM_PATHS - 1);
  start(all_paths());
  wait_aligned(40);
  frames(2);
  clear_counts();
  lat_before = latency;
  arm_pause(late, {tx_seq + 16'd2, WORD_W'(201)}, 12, 0);
  frames(4);
  $display("pause with 100 words of room: latency %0d -> %0d cycles, %0d provisional words invalid",
           lat_before, latency, early_invalid[late]);
  expect_true(latency - lat_before <= 100 + 2, $sformatf(
              "latency grew by %0d cycles with 100 words of room", latency - lat_before));
  expect_true(latency - lat_before >= 100 - 8, $sformatf(
              "latency grew by %0d cycles only, R did not hold", latency - lat_before));
  expect_true(early_invalid[late] > 0, "no provisional word was read before the word 0");
  expect_true(gap_bad[late] == 0, $sformatf("%0d words after the pause misjudged", gap_bad[late]));
  expect_true(late_valid[late] > 0, "no confirmed word valid");
  for (int p = 0; p < NUM_PATHS; p++) begin
    if (p != late) begin
      expect_true(invalid_rows[p] == 0, $sformatf("member %0d lost words", p));
      expect_true(in_window[p], $sformatf("member %0d is outside the window", p));
    end
    expect_true(oor_events[p] == 0, $sformatf("path %0d was alarmed", p));
  end
  expect_true(realigns == 0, "realigned");
endtask

// The same pauses, but five words are lost in each. The paths stay invalid
// from the pause until they lock again, and the two frames before the pause
// stay valid, also on path 2, which R reads long after the pause.
task automatic run_gap_lost();
  rate_num = 15;
  rate_den = 16;
  members  = all_paths();
  delay[0] = 3010;
  delay[1] = 2880;
  delay[2] = 10;
  delay[3] = 2970;
  start(all_paths());
  wait_aligned(40);
  frames(1);
  clear_counts();
  arm_pause(1, {tx_seq + 16'd2, WORD_W'(FRAME_WORDS / 2 + 1)}, 12, 5);
  arm_pause(2, {tx_seq + 16'd3, WORD_W'(FRAME_WORDS / 2)}, 12, 5);
  frames(16);
  for (int p = 1; p <= 2; p++) begin
    expect_true(gap_bad[p] == 0, $sformatf("path %0d: %0d words after the loss valid", p,
                                           gap_bad[p]));
    expect_true(early_invalid[p] >= 4 * FRAME_WORDS,
                $sformatf("path %0d: only %0d words after the loss checked", p,
                          early_invalid[p]));
    expect_true(old_invalid[p] == 0 && old_valid[p] > 0,
                $sformatf("path %0d: %0d words before the pause invalid", p, old_invalid[p]));
  end
  expect_true(invalid_rows[0] == 0 && invalid_rows[3] == 0, "a path without a pause lost words");
  clear_counts();
  frames(2);
  expect_true(all_valid(all_paths()), "a path is not valid again after its relock");
  expect_true(realigns == 0, "realigned");
endtask

// The parity path is the latest path. It counts as a member, so R is placed
// by it and it is valid from the first frame. With every data member down it
// paces R alone and no realignment happens.
task automatic run_parity_member();
  int par;
  par = NUM_PATHS - 1;
  rate_num = 15;
  rate_den = 16;
  members = all_paths();
  members[par] = 1'b0;
  parity.valid = 1'b1;
  parity.idx = 3'(par);
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 10 + 20 * p;
  delay[par] = 1500;
  start(all_paths());
  wait_aligned(40);
  clear_counts();
  frames(3);
  expect_true(all_valid(all_paths()), "a path was invalid with the parity path placed as member");
  expect_true(in_window[par] && oor_events[par] == 0, "the parity path is not in the window");
  expect_true(latency >= delay[par], $sformatf("latency %0d below the parity path's delay %0d",
                                               latency, delay[par]));
  // Data members down, the parity path alone
  outage(members, '0);
  clear_counts();
  frames(3);
  expect_true(rows > 2 * FRAME_WORDS, "R stopped with only the parity path locked");
  expect_true(invalid_rows[par] == 0, "the parity path lost words alone");
  for (int p = 0; p < NUM_PATHS; p++) if (p != par) line_restore(p, delay[p]);
  frames(6);
  clear_counts();
  frames(2);
  expect_true(all_valid(all_paths()), "the data members are not valid after they came back");
  expect_true(realigns == 0, $sformatf("%0d realignments", realigns));
endtask

// A member goes dead without losing lock until the watchdog fires. With
// parity in force R holds for it by guard_words words at most and then runs
// on. Without parity R holds until the path unlocks.
task automatic run_dead_member(input bit with_parity);
  int dead;
  int lat_before;
  int grown;
  int cap;
  dead = 1;
  rate_num = 15;
  rate_den = 16;
  cfg.los_cycles = 10'd1000;
  members = all_paths();
  if (with_parity) begin
    members[NUM_PATHS-1] = 1'b0;
    parity.valid = 1'b1;
    parity.idx = 3'(NUM_PATHS - 1);
  end
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 10 + 3 * p;
  start(all_paths());
  wait_aligned(40);
  frames(2);
  lat_before = latency;
  clear_counts();
  latency_max = 0;
  track_latency = 1'b1;
  line_down(dead);
  cycles(int'(cfg.los_cycles) + 200);
  track_latency = 1'b0;
  grown = latency_max - lat_before;
  // A held slot adds two words, each 16/15 cycles at this rate
  cap = (guard_used() * rate_den + rate_num - 1) / rate_num;
  for (int p = 0; p < NUM_PATHS; p++) begin
    if (p != dead) expect_true(invalid_rows[p] == 0, $sformatf("path %0d lost words", p));
  end
  expect_true(evt_los[dead] || !locked[dead], "the dead path is still locked");
  if (with_parity) begin
    expect_true(grown >= cap - 3 && grown <= cap + 3,
                $sformatf("latency grew by %0d cycles, cap %0d", grown, cap));
    expect_true(invalid_rows[dead] > int'(cfg.los_cycles) / 2,
                "R did not run on past the dead path");
  end else begin
    expect_true(grown >= int'(cfg.los_cycles) / 2,
                $sformatf("latency grew by %0d cycles only, R did not hold", grown));
  end
  expect_true(oor_events[dead] == 0, "the dead path was alarmed before it unlocked");
  $display("dead member: latency %0d, grew by %0d cycles (cap %0d)", lat_before, grown, cap);
endtask

// The latest member goes down and comes back at the same delay. The other
// paths all have spare margin, but R must not slew the latency down while the
// member is away, so it needs no hold and is valid again once it has
// relocked. Before its loss of signal the dead member holds R as usual.
task automatic run_member_down(input bit with_parity);
  int late;
  int lat_before;
  int lat_relock;
  late = 1;
  rate_num = 15;
  rate_den = 16;
  members = all_paths();
  if (with_parity) begin
    members[NUM_PATHS-1] = 1'b0;
    parity.valid = 1'b1;
    parity.idx = 3'(NUM_PATHS - 1);
  end
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 10 + 3 * p;
  delay[late] = 400;
  start(all_paths());
  wait_aligned(40);
  frames(2);
  lat_before = latency;
  latency_min = 1 << 30;
  latency_max = 0;
  track_latency = 1'b1;
  line_down(late);
  frames(6);
  line_restore(late, delay[late]);
  wait (locked[late]);
  lat_relock = latency;
  latency_max = 0;
  frames(3);
  track_latency = 1'b0;
  $display("member down: latency %0d, at least %0d while it was away, %0d at its relock", lat_before,
           latency_min, lat_relock);
  expect_true(latency_min >= lat_before - 3, $sformatf(
              "latency fell from %0d to %0d cycles while the member was down", lat_before,
              latency_min));
  expect_true(latency_max <= lat_relock + 3, $sformatf(
              "latency rose from %0d to %0d cycles after the member came back", lat_relock,
              latency_max));
  clear_counts();
  frames(2);
  expect_true(all_valid(all_paths()), "a path is not valid after the member came back");
  for (int p = 0; p < NUM_PATHS; p++)
    expect_true(oor_events[p] == 0, $sformatf("path %0d was alarmed", p));
  expect_true(realigns == 0, "realigned");
endtask

// With parity in force the latest member goes dead and uses up its allowance
// before its loss of signal. It comes back later by extra_cycles. A relock
// starts a fresh allowance, so a member that needs less than guard_words
// words is held for and valid again, and one that needs more is alarmed out
// of range and stays invalid while R runs on.
task automatic run_relock_hold(input int extra_cycles, input bit expect_oor);
  int late;
  int lat_before;
  int lat_dead;
  int grown;
  int cap;
  int relock_cycle;
  late = 1;
  rate_num = 15;
  rate_den = 16;
  members = all_paths();
  members[NUM_PATHS-1] = 1'b0;
  parity.valid = 1'b1;
  parity.idx = 3'(NUM_PATHS - 1);
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 10 + 3 * p;
  delay[late] = 40;
  start(all_paths());
  wait_aligned(40);
  frames(2);
  lat_before = latency;
  cap = (guard_used() * rate_den + rate_num - 1) / rate_num;
  // Dead until the loss of signal: R holds by the allowance, then runs on
  line_down(late);
  while (locked[late]) @(posedge clk);
  frames(1);
  lat_dead = latency;
  expect_true(lat_dead - lat_before >= cap - 3 && lat_dead - lat_before <= cap + 3, $sformatf(
              "latency grew by %0d cycles while the member was dead, cap %0d", lat_dead - lat_before,
              cap));
  clear_counts();
  line_restore(late, delay[late] + extra_cycles);
  wait (locked[late]);
  relock_cycle = now;
  frames(4);
  grown = latency - lat_dead;
  $display("relock: latency %0d -> %0d -> %0d cycles, member %0d cycles later, cap %0d",
           lat_before, lat_dead, latency, extra_cycles, cap);
  for (int p = 0; p < NUM_PATHS; p++) begin
    if (p != late) expect_true(invalid_rows[p] == 0, $sformatf("path %0d lost words", p));
  end
  expect_true(row_errors == 0, "a wrong word was passed as valid");
  if (!expect_oor) begin
    // The member needs extra_cycles less the first allowance, and the late
    // flag lets R overshoot by up to five words.
    expect_true(grown >= extra_cycles - cap - 2 && grown <= extra_cycles - cap + 8, $sformatf(
                "latency grew by %0d cycles after the relock for %0d", grown, extra_cycles - cap));
    clear_counts();
    frames(2);
    expect_true(all_valid(all_paths()), "the member is not valid after its hold");
    expect_true(oor_events[late] == 0 && in_window[late], "the member is out of the window");
  end else begin
    expect_true(grown >= cap - 3 && grown <= cap + 3, $sformatf(
                "latency grew by %0d cycles after the relock, cap %0d", grown, cap));
    expect_true(oor_events[late] > 0, "the member was not alarmed out of range");
    expect_true(locked[late] && !in_window[late], "the member is shown inside the window");
    clear_counts();
    frames(2);
    expect_true(invalid_rows[late] == rows && rows > 0, "the member was valid outside the window");
    expect_true(oor_events[late] >= 1, "the alarm stopped while the member stayed outside");
  end
  expect_true(realigns == 0, "realigned");
  expect_true(now - relock_cycle < 8 * FRAME_WORDS * rate_den / rate_num, "relock took too long");
endtask

// Fixed latency on three paths of four, 1,800 words. One path's line delay
// falls at once so that it ends 2,500 words earlier, and the line delivers
// faster while it catches up. Before the change that path paced R ahead of
// the other two until R read words they had not written. Now it stops pacing
// when it leads them by the guard, and it goes out of range when it leaves
// the window at the top. The other two stay valid and the latency returns.
task automatic run_pace_jump(input int jumper);
  int lat_before;
  int lead_cycles;
  logic [NUM_PATHS-1:0] used;
  rate_num = 3;
  rate_den = 4;
  used = 4'b0111;
  members = used;
  cfg.deskew_fixed = 1'b1;
  cfg.ref_member = 3'd0;
  cfg.lat_frames = 8'(1800 / FRAME_WORDS);
  cfg.lat_words = 12'(1800 % FRAME_WORDS);
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 3500;
  start(used);
  wait_aligned(40);
  frames(2);
  lat_before = latency;
  clear_counts();
  latency_min = 1 << 30;
  latency_max = 0;
  track_latency = 1'b1;
  lead_cycles = 2500 * rate_den / rate_num;
  delay[jumper] = delay[jumper] - lead_cycles;
  $display("cycle %0d: path %0d of three %0d cycles quicker", now, jumper, lead_cycles);
  // The line makes up a quarter of a word a cycle
  cycles(lead_cycles * rate_den + 4 * FRAME_WORDS);
  track_latency = 1'b0;
  $display("jump of path %0d: latency %0d cycles, %0d to %0d while it caught up, %0d after",
           jumper, lat_before, latency_min, latency_max, latency);
  for (int p = 0; p < 3; p++) begin
    if (p == jumper) continue;
    expect_true(invalid_rows[p] == 0, $sformatf("path %0d lost %0d words", p, invalid_rows[p]));
    expect_true(oor_events[p] == 0 && in_window[p], $sformatf("path %0d was put out of range", p));
  end
  expect_true(oor_events[jumper] != 0 && !in_window[jumper],
              "the path that ran ahead did not go out of range");
  // While it caught up R ran at most the guard and the pacing pipeline ahead
  expect_true(latency_min >= lat_before - (guard_used() + 6) * rate_den / rate_num, $sformatf(
              "R ran ahead: latency down to %0d cycles from %0d", latency_min, lat_before));
  expect_true(latency >= lat_before - 1 && latency <= lat_before + 1, $sformatf(
              "latency %0d cycles after the jump, %0d before", latency, lat_before));
  expect_true(realigns == 0, "realigned");
  clear_counts();
  frames(2);
  expect_true(valid_words[jumper] == 0, "the path out of range is still valid");
  for (int p = 0; p < 3; p++)
    if (p != jumper) expect_true(invalid_rows[p] == 0, $sformatf("path %0d lost words later", p));
endtask

// Fixed latency on two paths of four, as two data members or as one data
// member and its parity path (+PARITY=1). The reference goes dark and comes
// back: it writes nothing, so it is no witness, and the latency holds to the
// cycle while path 1 loses nothing. Then path 1's line delay falls so that it
// makes up 2,500 words at a quarter of a word a cycle. Its own cadence check
// sees it arrive early and path 0's does not, so it stops pacing and goes out
// of range when it leaves the window. Path 0 loses no word, and the latency
// comes back to within a cycle. Until the check has seen a frame, R runs
// ahead by up to two frames of what the line makes up, plus the guard and
// the pacing pipeline.
task automatic run_pace_two();
  int lat_before;
  int lead_cycles;
  int run_ahead;
  bit with_parity;
  logic [NUM_PATHS-1:0] used;
  rate_num = 3;
  rate_den = 4;
  used = 4'b0011;
  members = used;
  with_parity = $test$plusargs("PARITY");
  if (with_parity) begin
    members = 4'b0001;
    parity.valid = 1'b1;
    parity.idx = 3'd1;
  end
  cfg.deskew_fixed = 1'b1;
  cfg.ref_member = 3'd0;
  cfg.lat_frames = 8'(1800 / FRAME_WORDS);
  cfg.lat_words = 12'(1800 % FRAME_WORDS);
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 3500;
  start(used);
  wait_aligned(40);
  frames(2);
  lat_before = latency;
  clear_counts();
  latency_min = 1 << 30;
  latency_max = 0;
  track_latency = 1'b1;
  // The reference goes dark: path 1 leads it by far more than the guard
  // until its watchdog fires
  line_down(0);
  while (locked[0]) @(posedge clk);
  frames(1);
  line_restore(0, delay[0]);
  wait (locked[0]);
  frames(2);
  track_latency = 1'b0;
  $display("two paths, reference dark: latency %0d, %0d to %0d cycles", lat_before, latency_min,
           latency_max);
  expect_true(latency_min >= lat_before - 1 && latency_max <= lat_before + 1, $sformatf(
              "latency %0d to %0d cycles with the reference dark, %0d before", latency_min,
              latency_max, lat_before));
  expect_true(invalid_rows[1] == 0, "path 1 lost words while the reference was dark");
  expect_true(realigns == 0, "realigned");
  clear_counts();
  frames(2);
  expect_true(all_valid(used), "a path is not valid after the reference came back");

  // Path 1 makes up 2,500 words
  clear_counts();
  latency_min = 1 << 30;
  latency_max = 0;
  track_latency = 1'b1;
  lead_cycles = 2500 * rate_den / rate_num;
  delay[1] = delay[1] - lead_cycles;
  $display("cycle %0d: path 1 of two %0d cycles quicker", now, lead_cycles);
  cycles(lead_cycles * rate_den + 4 * FRAME_WORDS);
  track_latency = 1'b0;
  run_ahead = (2 * FRAME_WORDS * (rate_den - rate_num) / rate_num + guard_used() + 6) * rate_den /
      rate_num;
  $display("two paths, path 1 2,500 words ahead: latency %0d cycles before, %0d to %0d meanwhile, %0d after",
           lat_before, latency_min, latency_max, latency);
  expect_true(invalid_rows[0] == 0, $sformatf("path 0 lost %0d words", invalid_rows[0]));
  expect_true(oor_events[0] == 0 && in_window[0], "path 0 was put out of range");
  expect_true(oor_events[1] != 0 && !in_window[1], "the path that ran ahead did not go out of range");
  expect_true(latency_min >= lat_before - run_ahead, $sformatf(
              "R ran ahead: latency down to %0d cycles from %0d", latency_min, lat_before));
  expect_true(latency >= lat_before - 1 && latency <= lat_before + 1, $sformatf(
              "latency %0d cycles after the jump, %0d before", latency, lat_before));
  expect_true(realigns == 0, "realigned");
  clear_counts();
  frames(2);
  expect_true(valid_words[1] == 0, "the path out of range is still valid");
  expect_true(invalid_rows[0] == 0, "path 0 lost words later");
  expect_true(row_errors == 0, "a wrong word was passed as valid");
endtask

// Fixed latency on three paths of four. Two of them go dark at once and stay
// locked until their loss of signal, so the third leads both by far more
// than the guard. They write nothing, so the third is not held back, paces
// alone before and after their watchdog, and the latency holds.
task automatic run_pace_alone();
  int lat_before;
  logic [NUM_PATHS-1:0] used;
  used = 4'b0111;
  members = used;
  cfg.deskew_fixed = 1'b1;
  cfg.ref_member = 3'd0;
  cfg.lat_frames = 8'(1800 / FRAME_WORDS);
  cfg.lat_words = 12'(1800 % FRAME_WORDS);
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 400 + 7 * p;
  start(used);
  wait_aligned(40);
  frames(2);
  lat_before = latency;
  clear_counts();
  latency_min = 1 << 30;
  latency_max = 0;
  track_latency = 1'b1;
  line_down(0);
  line_down(1);
  while (locked[0] || locked[1]) @(posedge clk);
  frames(2);
  expect_true(rows > FRAME_WORDS, "R stopped with one path left");
  line_restore(0, delay[0]);
  line_restore(1, delay[1]);
  wait (locked[0] && locked[1]);
  frames(2);
  track_latency = 1'b0;
  $display("one path alone: latency %0d, %0d to %0d cycles", lat_before, latency_min, latency_max);
  expect_true(latency_min >= lat_before - 1 && latency_max <= lat_before + 1, $sformatf(
              "latency %0d to %0d cycles with one path left, %0d before", latency_min, latency_max,
              lat_before));
  expect_true(invalid_rows[2] == 0, "the path left alone lost words");
  expect_true(realigns == 0, "realigned");
  clear_counts();
  frames(2);
  expect_true(all_valid(used), "a path is not valid after the others came back");
endtask

// Fixed latency near the top of the window on two paths with equal delays.
// The reference goes dark for good and stays locked until its watchdog. The
// other path keeps pacing R, stays inside the window and valid, and the link
// stays aligned at the same latency.
task automatic run_ref_dark_fixed();
  int lat_words;
  int lat_before;
  logic [NUM_PATHS-1:0] used;
  used = '0;
  used[1:0] = 2'b11;
  members = used;
  cfg.los_cycles = 10'd256;
  cfg.deskew_fixed = 1'b1;
  cfg.ref_member = 3'd0;
  lat_words = DESKEW_WORDS - guard_used() - ((DESKEW_WORDS > 64) ? 100 : 1);
  cfg.lat_frames = 8'(lat_words / FRAME_WORDS);
  cfg.lat_words = 12'(lat_words % FRAME_WORDS);
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 20;
  start(used);
  wait_aligned(40);
  frames(2);
  lat_before = latency;
  clear_counts();
  realigns = 0;
  line_down(0);
  while (locked[0]) @(posedge clk);
  frames(4);
  $display("reference dark at L = %0d: latency %0d then %0d cycles, path 1 %0d valid, %0d invalid",
           lat_words, lat_before, latency, valid_words[1], invalid_rows[1]);
  expect_true(aligned && realigns == 0, "realigned with the reference dark");
  expect_true(invalid_rows[1] == 0 && oor_events[1] == 0 && in_window[1],
              "the live path left the window");
  expect_true(latency >= lat_before - 1 && latency <= lat_before + 1,
              $sformatf("latency %0d cycles, %0d before", latency, lat_before));
  expect_true(row_errors == 0, "a wrong word was passed as valid");
endtask

// Minimum latency. The reference is the latest member, SKEW words behind the
// others, and its line pauses twice without losing a word and then delivers
// every word later. With parity off R holds for it and nothing is lost.
// With +PARITY=1 the last path is the parity member and the line loses LOST
// words in a gap shorter than its watchdog. The gap then costs no row more
// than one erased lane and no realignment.
task automatic run_ref_pause_min();
  int skew_words;
  int pauses[2];
  int lost;
  bit with_parity;
  skew_words = (DESKEW_WORDS > 64) ? 200 : 1;
  lost = 0;
  pauses = (DESKEW_WORDS > 64) ? '{8, 175} : '{8, 6};
  void'($value$plusargs("SKEW=%d", skew_words));
  void'($value$plusargs("LOST=%d", lost));
  with_parity = $test$plusargs("PARITY");
  cfg.los_cycles = with_parity ? 10'd1023 : 10'd256;
  members = all_paths();
  if (with_parity) begin
    members[NUM_PATHS-1] = 1'b0;
    parity.valid = 1'b1;
    parity.idx = 3'(NUM_PATHS - 1);
  end
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 20;
  delay[0] = 20 + skew_words;
  start(all_paths());
  wait_aligned(40);
  frames(2);
  clear_counts();
  realigns = 0;
  if (lost != 0) begin
    arm_pause(0, {tx_seq + 16'd2, WORD_W'(FRAME_WORDS / 2 + 1)}, lost, lost);
  end else begin
    arm_pause(0, {tx_seq + 16'd2, WORD_W'(FRAME_WORDS / 2 + 1)}, pauses[0], 0);
    arm_pause(0, {tx_seq + 16'd5, WORD_W'(FRAME_WORDS / 4 + 1)}, pauses[1], 0);
  end
  frames(12 + ((lost != 0) ? 8 : 0));
  $display("reference pauses: invalid %0d %0d, rows %0d, unrecoverable %0d, realignments %0d",
           invalid_rows[0], invalid_rows[1], rows, unrec_rows, realigns);
  expect_true(realigns == 0, "realigned");
  if (with_parity) begin
    expect_true(unrec_rows == 0, $sformatf("%0d rows with two lanes erased", unrec_rows));
    for (int p = 1; p < NUM_PATHS; p++)
    expect_true(invalid_rows[p] == 0, $sformatf("path %0d lost words", p));
  end else begin
    expect_true(all_valid(all_paths()), "a member lost words to the pauses");
  end
  for (int p = 1; p < NUM_PATHS; p++)
  expect_true(oor_events[p] == 0, $sformatf("path %0d was alarmed", p));
  expect_true(row_errors == 0, "a wrong word was passed as valid");
endtask

// Fixed latency, reference path 2. The far end's lines carry nothing for 356
// cycles while their delays fall, so path 0 (and path 7 of eight) sees a gap
// shorter than its watchdog and keeps lock while the others relock. Once all are back the
// latency must be what it was, after one realignment at most. Path 0 counted
// on over its gap, so it is only valid again after its own slip is found and
// it has relocked, some seven frames after the gap.
task automatic run_fixed_outage_kept();
  int lat_before;
  int first_delays[8] = '{232, 263, 182, 153, 241, 246, 150, 242};
  int second_delays[8] = '{121, 210, 182, 114, 216, 233, 101, 140};
  cfg.los_cycles = 10'd256;
  cfg.deskew_fixed = 1'b1;
  cfg.ref_member = 3'd2;
  cfg.lat_frames = 8'(716 / FRAME_WORDS);
  cfg.lat_words = 12'(716 % FRAME_WORDS);
  members = all_paths();
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = first_delays[p];
  start(all_paths());
  wait_aligned(40);
  frames(2);
  lat_before = latency;
  for (int i = 0; i < 2; i++) begin
    realigns = 0;
    for (int p = 0; p < NUM_PATHS; p++) line_up[p] = 1'b0;
    cycles(356);
    for (int p = 0; p < NUM_PATHS; p++) begin
      delay[p] = (i == 0) ? second_delays[p] : first_delays[p];
      line_up[p] = 1'b1;
    end
    while (locked != all_paths()) @(posedge clk);
    frames(4);
    $display("outage %0d with path 0 in lock: latency %0d cycles, %0d before, %0d realignments",
             i, latency, lat_before, realigns);
    expect_true(latency >= lat_before - 1 && latency <= lat_before + 1,
                $sformatf("outage %0d: latency %0d cycles, %0d before", i, latency, lat_before));
    expect_true(realigns <= 1, $sformatf("outage %0d: %0d realignments", i, realigns));
    frames(3);
    clear_counts();
    frames(2);
    expect_true(all_valid(all_paths()), "a path is not valid after the outage");
  end
  expect_true(row_errors == 0, "a wrong word was passed as valid");
endtask

// Fixed latency at eight paths, reference path 5. Every line goes dark for
// 510 cycles and comes back on the other of two sets of delays, the
// reference's the same in both, and the link realigns each time. The latency
// must be the same to one cycle after every alignment.
task automatic run_fixed_phase();
  int first;
  int set_a[8] = '{190, 88, 95, 239, 187, 163, 121, 166};
  int set_b[8] = '{126, 93, 91, 168, 215, 163, 153, 227};
  int lowest;
  int highest;
  cfg.los_cycles = 10'd256;
  cfg.deskew_fixed = 1'b1;
  cfg.ref_member = 3'(5 % NUM_PATHS);
  cfg.lat_frames = 8'(622 / FRAME_WORDS);
  cfg.lat_words = 12'(622 % FRAME_WORDS);
  members = all_paths();
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = set_a[p%8];
  start(all_paths());
  wait_aligned(40);
  frames(2);
  first = latency;
  lowest = latency;
  highest = latency;
  for (int i = 0; i < 6; i++) begin
    for (int p = 0; p < NUM_PATHS; p++) line_up[p] = 1'b0;
    cycles(510);
    for (int p = 0; p < NUM_PATHS; p++) begin
      delay[p] = (i % 2 == 0) ? set_b[p%8] : set_a[p%8];
      line_up[p] = 1'b1;
    end
    wait_aligned(40);
    frames(2);
    if (latency < lowest) lowest = latency;
    if (latency > highest) highest = latency;
    $display("alignment %0d: latency %0d cycles", i, latency);
  end
  expect_true(highest - lowest <= 1, $sformatf("latency %0d to %0d cycles", lowest, highest));
  expect_true(row_errors == 0, "a wrong word was passed as valid");
endtask

// Minimum latency. The far end's sequence number jumps back by JUMP frames at
// a frame boundary with no gap on any line. R must realign within a few
// frames and every path must then be valid.
task automatic run_seq_back();
  int jump;
  jump = 172;
  void'($value$plusargs("JUMP=%d", jump));
  members = all_paths();
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 20 + 3 * p;
  start(all_paths());
  wait_aligned(40);
  frames(2);
  realigns = 0;
  restart_seq = tx_seq - 16'(jump) + 16'd1;
  restart_pending = 1'b1;
  while (restart_pending) @(posedge clk);
  frames(6 + 2 * DESKEW_WORDS / FRAME_WORDS);
  $display("sequence back by %0d frames: realignments %0d, aligned %0d", jump, realigns, aligned);
  expect_true(realigns != 0, "no realignment after the backward jump");
  expect_true(aligned, "not aligned again after the backward jump");
  clear_counts();
  frames(3);
  expect_true(rows > 2 * FRAME_WORDS, "too few rows after the backward jump");
  expect_true(all_valid(all_paths()), "paths not valid after the backward jump");
  expect_true(row_errors == 0, "a wrong word was passed as valid");
endtask

// Minimum latency at r = 3/4 on lines of 20 to 28 cycles and one of 60 for
// the last path. The far end's sequence number jumps back by JUMP frames
// (172) at a frame boundary, and the last path's line holds word 1 of the
// first frame that it writes at its new number for STALL cycles (3). The
// jump reaches that path last and the deskew realigns at its word 0, so its
// run start moves after the realignment, while the new placement is under
// way. The placement must start again from the new run start: exactly one
// realignment, R at word 0 of a frame that every path holds at its new
// number and at most four frames on, the latest path 16 to 32 words ahead of
// the first row, and then every path valid in every row with no alarm and
// the latency unchanged.
task automatic run_seq_back_split();
  int jump;
  int stall;
  int last;
  int lat_before;
  int started;
  int margin;
  int check_rows;
  logic [SEQ_W-1:0] first_new;
  pos_t first_held;
  pos_t from_held;
  jump  = 172;
  stall = 3;
  void'($value$plusargs("JUMP=%d", jump));
  void'($value$plusargs("STALL=%d", stall));
  rate_num = 3;
  rate_den = 4;
  last = NUM_PATHS - 1;
  members = all_paths();
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 20 + 4 * p;
  delay[last] = 60;
  check_rows = 3 * FRAME_WORDS;
  start(all_paths());
  wait_aligned(40);
  frames(3);

  while (tx_word != FRAME_WORDS / 2) @(posedge clk);
  lat_before = latency;
  realigns = 0;
  placed_rows = 0;
  first_new = tx_seq + 16'd1 - 16'(jump);
  first_held = {first_new + 16'd1, WORD_W'(0)};
  stall_pos[last] = first_held + 1'b1;
  stall_cycles[last] = stall;
  stall_armed[last] = 1'b1;
  watch_pos[last] = first_held + 1'b1;
  restart_seq = first_new;
  restart_pending = 1'b1;
  started = now;
  while (placed_rows == 0 || rows_after_last < check_rows) begin
    @(posedge clk);
    if (now - started > 12 * FRAME_WORDS * rate_den / rate_num)
      fail($sformatf("%0d realignments, %0d placements, %0d rows after the last", realigns,
                     placed_rows, rows_after_last));
  end
  // The frame that carries the first new number is written at the old count
  from_held = placed_row[0] - first_held;
  margin = placed_margin[0][0];
  for (int p = 1; p < NUM_PATHS; p++) if (placed_margin[0][p] < margin) margin = placed_margin[0][p];
  $display("sequence back by %0d frames, path %0d stalled %0d cycles: word 1 written %0d cycles after the realignment",
           jump, last, stall, watch_cycle[last] - realign_cycle);
  $display("first row {%0d,%0d} %0d cycles after the jump, first frame held {%0d,0}, latest path %0d words ahead",
           placed_row[0][POS_W-1:WORD_W], placed_row[0][WORD_W-1:0], placed_cycle[0] - started,
           first_new + 16'd1, margin);
  $display("%0d realignments, latency %0d -> %0d cycles", realigns, lat_before, latency);
  expect_true(!stall_armed[last] && watch_cycle[last] > realign_cycle, $sformatf(
              "path %0d wrote word 1 of frame %0d no later than the realignment", last,
              first_new + 16'd1));
  expect_true(realigns == 1, $sformatf("%0d realignments", realigns));
  expect_true(placed_rows == 1, $sformatf("%0d placements let rows out", placed_rows));
  expect_true(placed_row[0][WORD_W-1:0] == '0, $sformatf("R placed at word %0d",
                                                      placed_row[0][WORD_W-1:0]));
  expect_true(!from_held[POS_W-1] && int'(from_held) < 4 * FRAME_WORDS, $sformatf(
              "R placed at {%0d,%0d}, first frame held at its new number {%0d,0}",
              placed_row[0][POS_W-1:WORD_W], placed_row[0][WORD_W-1:0], first_new + 16'd1));
  expect_true(margin >= guard_used() && margin <= guard_used() + 16, $sformatf(
              "first row left %0d words behind the latest path, %0d to %0d expected", margin,
              guard_used(), guard_used() + 16));
  for (int p = 0; p < NUM_PATHS; p++) begin
    expect_true(invalid_after_first[p] == 0, $sformatf(
                "path %0d invalid in %0d of %0d rows after the realignment", p,
                invalid_after_first[p], rows_after_first));
    expect_true(oor_after_first[p] == 0, $sformatf(
                "path %0d alarmed out of range %0d times after the realignment", p,
                oor_after_first[p]));
  end
  expect_true(latency >= lat_before - 2 && latency <= lat_before + 2,
              $sformatf("latency %0d cycles, %0d before", latency, lat_before));
  expect_true(row_errors == 0, "a wrong word was passed as valid");
endtask

// The far end's sequence number jumps forward by JUMP frames at a frame
// boundary with no gap on any line, JUMPS times. Eight paths have lines of 48
// to 148 cycles. At two paths the short line takes 9 cycles (48 in the larger
// builds) and the long one LONGEST (12 and 148 by default). The short lines
// therefore see the jump first and the longest last. With +SWEEP=1 the
// longest line is one cycle longer at every jump after the first, which moves
// its jump through the placement that the others set off. Each jump must cost
// exactly one realignment, whose R starts at word 0 of a frame that every path
// holds at its new number, with the latest path at its guard (the reference at
// L with +REF). Every path must then be valid in every row with no alarm, and
// the latency must be what it was before the jump, plus the longest line's
// extra cycle with +SWEEP=1.
task automatic run_seq_jump_fwd();
  int line_delays[8] = '{106, 132, 148, 64, 48, 62, 128, 120};
  int jump;
  int jumps;
  int sweep;
  int ref_path;
  int longest;
  int fixed_words;
  int lat_before;
  int lat_expected;
  int check_rows;
  int started;
  int margin_low;
  int margin_high;
  string kept_path;
  logic [SEQ_W-1:0] first_new;
  pos_t first_held;
  jump = 1778;
  jumps = 3;
  sweep = 0;
  ref_path = -1;
  fixed_words = 600;
  void'($value$plusargs("JUMP=%d", jump));
  void'($value$plusargs("JUMPS=%d", jumps));
  void'($value$plusargs("SWEEP=%d", sweep));
  void'($value$plusargs("REF=%d", ref_path));
  members = all_paths();
  if (NUM_PATHS == 8) begin
    for (int p = 0; p < NUM_PATHS; p++) delay[p] = line_delays[p];
  end else begin
    for (int p = 0; p < NUM_PATHS; p++) delay[p] = (DESKEW_WORDS <= 64) ? 9 : 48;
    delay[NUM_PATHS-1] = (DESKEW_WORDS <= 64) ? 12 : 148;
  end
  longest = 0;
  for (int p = 0; p < NUM_PATHS; p++) if (delay[p] > delay[longest]) longest = p;
  void'($value$plusargs("LONGEST=%d", delay[longest]));
  if (ref_path >= 0) begin
    cfg.deskew_fixed = 1'b1;
    cfg.ref_member = 3'(ref_path);
    cfg.lat_frames = 8'(fixed_words / FRAME_WORDS);
    cfg.lat_words = 12'(fixed_words % FRAME_WORDS);
  end
  check_rows = (FRAME_WORDS >= 64) ? 3 * FRAME_WORDS : 8 * FRAME_WORDS;
  start(all_paths());
  wait_aligned(40);
  frames(3);

  for (int i = 0; i < jumps; i++) begin
    // Frame n is on the wire, and frame n + JUMP follows it
    while (tx_word != FRAME_WORDS / 2) @(posedge clk);
    lat_before = latency;
    lat_expected = lat_before;
    if (sweep != 0 && i != 0) begin
      delay[longest] = delay[longest] + 1;
      if (ref_path < 0 || ref_path == longest) lat_expected = lat_before + 1;
    end
    realigns = 0;
    placed_rows = 0;
    first_new = tx_seq + 16'(jump);
    first_held = {first_new + 16'd1, WORD_W'(0)};
    restart_seq = first_new;
    restart_pending = 1'b1;
    started = now;
    while (placed_rows == 0 || rows_after_last < check_rows) begin
      @(posedge clk);
      if (now - started > 12 * FRAME_WORDS + 1000)
        fail($sformatf("jump %0d: %0d realignments, %0d placements, %0d rows after the last",
                       i, realigns, placed_rows, rows_after_last));
    end
    $display("jump %0d by %0d frames, longest line %0d cycles: %0d realignments, latency %0d -> %0d cycles",
             i, jump, delay[longest], realigns, lat_before, latency);
    expect_true(realigns == 1, $sformatf("jump %0d: %0d realignments", i, realigns));

    // Every placement that let rows out. The frame that carries the first new
    // number is written at the old count, so the first frame that every path
    // holds is the next one, and R must start there or within the four frames
    // of the alignment target after it. The first row leaves once the latest
    // path (the reference) has reached R plus the latency, seen through a
    // phase of at most 11 words, the three words of the read pipeline and one
    // pair.
    if (ref_path >= 0) begin
      kept_path  = "reference";
      margin_low = fixed_words;
    end else begin
      kept_path  = "latest path";
      margin_low = guard_used();
    end
    margin_high = margin_low + 11 + 3 + 2;
    for (int k = 0; k < placed_rows && k < PLACED_KEPT; k++) begin
      pos_t from_held;
      int   margin;
      from_held = placed_row[k] - first_held;
      margin = placed_margin[k][(ref_path >= 0) ? ref_path : 0];
      if (ref_path < 0)
        for (int p = 1; p < NUM_PATHS; p++)
          if (placed_margin[k][p] < margin) margin = placed_margin[k][p];
      $display("  placement %0d: first row {%0d,%0d} %0d cycles after the jump, %s %0d words ahead",
               k, placed_row[k][POS_W-1:WORD_W], placed_row[k][WORD_W-1:0],
               placed_cycle[k] - started, kept_path, margin);
      expect_true(placed_row[k][WORD_W-1:0] == '0, $sformatf(
                  "jump %0d: R placed at word %0d", i, placed_row[k][WORD_W-1:0]));
      expect_true(!from_held[POS_W-1] && int'(from_held) < 4 * FRAME_WORDS, $sformatf(
                  "jump %0d: R placed at {%0d,%0d}, first frame held at its new number {%0d,0}",
                  i, placed_row[k][POS_W-1:WORD_W], placed_row[k][WORD_W-1:0], first_new + 16'd1));
      expect_true(margin >= margin_low && margin <= margin_high, $sformatf(
                  "jump %0d: first row left %0d words behind the %s, %0d to %0d expected", i,
                  margin, kept_path, margin_low, margin_high));
    end

    for (int p = 0; p < NUM_PATHS; p++) begin
      expect_true(invalid_after_first[p] == 0, $sformatf(
                  "jump %0d: path %0d invalid in %0d of %0d rows after the realignment", i, p,
                  invalid_after_first[p], rows_after_first));
      expect_true(oor_after_first[p] == 0, $sformatf(
                  "jump %0d: path %0d alarmed out of range %0d times after the realignment", i, p,
                  oor_after_first[p]));
    end
    expect_true(latency >= lat_expected - 1 && latency <= lat_expected + 1, $sformatf(
                "jump %0d: latency %0d cycles, %0d expected", i, latency, lat_expected));
  end
  expect_true(row_errors == 0, "a wrong word was passed as valid");
endtask

// Minimum latency at r = 1 with a guard of 7. Path 1 is the earliest member,
// AHEAD words (six by default) ahead of path 0, and its line goes dark for
// DARK cycles (468) and comes back at the same delay. Any hold taken for it
// while it was dark must stop short of where it comes back, so it is valid
// again within four frames of its relock. +PARITY=1 makes path 1 the parity
// path of path 0, whose hold is capped at the guard.
task automatic run_dark_early();
  int ahead;
  int dark;
  int los;
  bit with_parity;
  ahead = 6;
  dark = 468;
  los = 256;
  void'($value$plusargs("AHEAD=%d", ahead));
  void'($value$plusargs("DARK=%d", dark));
  void'($value$plusargs("LOS=%d", los));
  with_parity = $test$plusargs("PARITY");
  cfg.los_cycles = 10'(los);
  cfg.guard_words = 8'd7;
  members = all_paths();
  if (with_parity) begin
    members[NUM_PATHS-1] = 1'b0;
    parity.valid = 1'b1;
    parity.idx = 3'(NUM_PATHS - 1);
  end
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 20;
  delay[0] = 20 + ahead;
  start(all_paths());
  wait_aligned(40);
  frames(2);
  realigns = 0;
  line_down(1);
  cycles(dark);
  line_up[1] = 1'b1;
  while (!locked[1]) @(posedge clk);
  frames(4);
  clear_counts();
  frames(4);
  $display("earliest member dark for %0d cycles: valid %0d, invalid %0d, alarms %0d",
           dark, valid_words[1], invalid_rows[1], oor_events[1]);
  expect_true(all_valid(all_paths()) && oor_events[1] == 0 && in_window[1],
              "the member is not valid within four frames of its relock");
  expect_true(realigns == 0, "realigned");
  expect_true(row_errors == 0, "a wrong word was passed as valid");
endtask

// Fixed latency at eight paths, reference path 2, L = 716. The line delays
// rise on every path but the reference, so each pauses for 13 to 111 cycles
// without losing a word, and software realigns at once. Then the far end
// sends nothing for 356 cycles from row 64 (row 128 the second time) while
// the delays fall back, so paths 0 and 7 keep lock over their gaps and the
// others relock. The latency must be the one of the first alignment, to a
// cycle, after each realignment and each relock.
task automatic run_fixed_realign_pause();
  int lat_first;
  int low_delays[8] = '{121, 210, 182, 114, 216, 233, 101, 140};
  int high_delays[8] = '{232, 263, 182, 153, 241, 246, 150, 242};
  cfg.los_cycles = 10'd256;
  cfg.deskew_fixed = 1'b1;
  cfg.ref_member = 3'd2;
  cfg.lat_frames = 8'(716 / FRAME_WORDS);
  cfg.lat_words = 12'(716 % FRAME_WORDS);
  members = all_paths();
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = low_delays[p];
  start(all_paths());
  wait_aligned(40);
  frames(2);
  lat_first = latency;
  for (int i = 0; i < 2; i++) begin
    for (int p = 0; p < NUM_PATHS; p++) delay[p] = high_delays[p];
    realign_command();
    wait_aligned(40);
    frames(3);
    $display("realignment %0d with the lines pausing: latency %0d cycles, first %0d", i, latency,
             lat_first);
    expect_true(latency >= lat_first - 1 && latency <= lat_first + 1,
                $sformatf("realignment %0d: latency %0d cycles, first %0d", i, latency, lat_first));
    while (tx_word != 64 * (i + 1)) @(posedge clk);
    realigns = 0;
    for (int p = 0; p < NUM_PATHS; p++) line_up[p] = 1'b0;
    cycles(356);
    for (int p = 0; p < NUM_PATHS; p++) begin
      delay[p]   = low_delays[p];
      line_up[p] = 1'b1;
    end
    while (locked != all_paths()) @(posedge clk);
    frames(4);
    $display("outage %0d from row %0d: latency %0d cycles, %0d realignments", i, 64 * (i + 1),
             latency, realigns);
    expect_true(latency >= lat_first - 1 && latency <= lat_first + 1,
                $sformatf("outage %0d: latency %0d cycles, first %0d", i, latency, lat_first));
    expect_true(realigns <= 1, $sformatf("outage %0d: %0d realignments", i, realigns));
    frames(3);
    clear_counts();
    frames(2);
    expect_true(all_valid(all_paths()), $sformatf("a path is not valid after outage %0d", i));
  end
  expect_true(row_errors == 0, "a wrong word was passed as valid");
endtask

// Fixed latency, reference path 2 of four, L = 716. The line delays of paths
// 1 and 3 rise by 53 and 39 cycles, so both pause in lock and lag by as many
// words, and then the reference goes dark. Software realigns and R is placed
// from path 0 at its stored offset. Path 0 must not lead while the compare
// stage still holds the estimates of the old offsets, so it keeps its offset
// and goes on pacing R alone once paths 1 and 3 are dark too. The command
// costs exactly one realignment and the latency stays that of the first
// alignment throughout.
task automatic run_fixed_realign_moved();
  int lat_first;
  int rises;
  int low_delays[4] = '{121, 210, 182, 114};
  int high_delays[4] = '{121, 263, 182, 153};
  cfg.los_cycles = 10'd256;
  // The dark reference holds the placement back for the whole timeout
  cfg.align_timeout = 8'd2;
  cfg.deskew_fixed = 1'b1;
  cfg.ref_member = 3'd2;
  cfg.lat_frames = 8'(716 / FRAME_WORDS);
  cfg.lat_words = 12'(716 % FRAME_WORDS);
  members = all_paths();
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = low_delays[p%4];
  start(all_paths());
  wait_aligned(40);
  frames(2);
  lat_first = latency;

  // Paths 1 and 3 pause, then the reference goes dark
  realigns = 0;
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = high_delays[p%4];
  frames(1);
  line_down(2);
  while (locked[2]) @(posedge clk);
  expect_true(realigns == 0, $sformatf("%0d realignments before the command", realigns));

  rises = aligned_rises;
  realign_command();
  wait_aligned(40);
  frames(3);
  $display("reference dark: %0d realignments, %0d alignments, latency %0d cycles, first %0d",
           realigns, aligned_rises - rises, latency, lat_first);
  expect_true(realigns == 1, $sformatf("%0d realignments for one command", realigns));
  expect_true(aligned_rises - rises == 1,
              $sformatf("aligned %0d times after one command", aligned_rises - rises));
  expect_true(latency >= lat_first - 1 && latency <= lat_first + 1,
              $sformatf("latency %0d cycles, first %0d", latency, lat_first));

  // Path 0 left alone
  line_down(1);
  line_down(3);
  while (locked[1] || locked[3]) @(posedge clk);
  clear_counts();
  frames(2);
  $display("path 0 alone: %0d realignments, aligned %0d, latency %0d cycles, %0d valid, %0d not",
           realigns, aligned, latency, valid_words[0], invalid_rows[0]);
  expect_true(aligned && realigns == 1, "realigned with path 0 still writing");
  expect_true(rows > FRAME_WORDS && all_valid(NUM_PATHS'(1)), "path 0 is not valid alone");
  expect_true(latency >= lat_first - 1 && latency <= lat_first + 1,
              $sformatf("path 0 alone: latency %0d cycles, first %0d", latency, lat_first));
  expect_true(row_errors == 0, "a wrong word was passed as valid");
endtask

// Fixed latency at r = 1, reference path 1. The reference alone loses signal
// and comes back SHIFT cycles later (earlier when negative) while the other
// paths pace R on. R must then trail the relocked reference by L again, so
// the latency moves by SHIFT to a cycle. A late R is placed anew once. An
// early R waits for the reference without a realignment.
task automatic run_fixed_ref_shift();
  int shift;
  int lat_before;
  int ref_delay;
  shift = 10;
  void'($value$plusargs("SHIFT=%d", shift));
  cfg.los_cycles = 10'd256;
  cfg.deskew_fixed = 1'b1;
  cfg.ref_member = 3'd1;
  cfg.lat_frames = 8'(600 / FRAME_WORDS);
  cfg.lat_words = 12'(600 % FRAME_WORDS);
  members = all_paths();
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 40 + 30 * p;
  ref_delay = delay[1];
  start(all_paths());
  wait_aligned(40);
  frames(2);
  lat_before = latency;
  realigns = 0;
  line_down(1);
  while (locked[1]) @(posedge clk);
  line_restore(1, ref_delay + shift);
  while (!locked[1]) @(posedge clk);
  frames(3);
  $display("reference delay moved by %0d cycles: latency %0d cycles, %0d before, %0d realignments",
           shift, latency, lat_before, realigns);
  expect_true(latency >= lat_before + shift - 1 && latency <= lat_before + shift + 1,
              $sformatf("latency %0d cycles, %0d expected", latency, lat_before + shift));
  expect_true(realigns == ((shift < 0) ? 1 : 0), $sformatf("%0d realignments", realigns));
  clear_counts();
  frames(2);
  expect_true(all_valid(all_paths()), "a path is not valid after the relock");
  expect_true(row_errors == 0, "a wrong word was passed as valid");
endtask

// Fixed latency L = 600 at r = 1, reference path 0. Path MOVED goes dark
// past its watchdog while the others pace R, and comes back on a line SHIFT
// cycles longer (shorter when negative), having lost the words in between.
// With +HOLD=n its line instead holds its words from word 0 of a frame for n
// cycles, so it unlocks and relocks without losing a word and comes back n
// cycles later. Either way its old offset goes with the unlock and a new one
// is taken at the relock, so the latency stays that of the first alignment to
// a cycle and no other path loses a word. Then every other path goes dark,
// and MOVED must pace R alone at the same latency, valid in every row.
// +PATHS=2 uses paths 0 and 1 only, so the moved path has a single witness
// and a shift past the guard is not seen as a lead.
task automatic run_relock_offset();
  int shift;
  int hold;
  int moved;
  int used_paths;
  int lat_first;
  logic [NUM_PATHS-1:0] used;
  logic [NUM_PATHS-1:0] others;
  shift = 0;
  hold = 0;
  used_paths = NUM_PATHS;
  void'($value$plusargs("SHIFT=%d", shift));
  void'($value$plusargs("HOLD=%d", hold));
  void'($value$plusargs("PATHS=%d", used_paths));
  used = '0;
  for (int p = 0; p < used_paths; p++) used[p] = 1'b1;
  moved = (used_paths > 2) ? 2 : 1;
  others = used;
  others[moved] = 1'b0;
  cfg.los_cycles = 10'd256;
  cfg.deskew_fixed = 1'b1;
  cfg.ref_member = 3'd0;
  cfg.lat_frames = 8'(600 / FRAME_WORDS);
  cfg.lat_words = 12'(600 % FRAME_WORDS);
  members = used;
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 200 + 30 * p;
  start(used);
  wait_aligned(40);
  frames(2);
  lat_first = latency;
  realigns = 0;
  latency_min = 1 << 30;
  latency_max = 0;
  track_latency = 1'b1;
  clear_counts();

  // Away and back
  if (hold != 0) begin
    stall_pos[moved] = {tx_seq + 16'd2, WORD_W'(0)};
    stall_cycles[moved] = hold;
    stall_armed[moved] = 1'b1;
    while (locked[moved] || stall_armed[moved]) @(posedge clk);
  end else begin
    line_down(moved);
    while (locked[moved]) @(posedge clk);
    line_restore(moved, delay[moved] + shift);
  end
  while (!locked[moved]) @(posedge clk);
  frames(3);
  $display("path %0d back %0d cycles later: latency %0d to %0d cycles, first %0d, invalid rows %p",
           moved, (hold != 0) ? hold : shift, latency_min, latency_max, lat_first, invalid_rows);
  expect_true(latency_min >= lat_first - 1 && latency_max <= lat_first + 1, $sformatf(
              "latency %0d to %0d cycles around the relock, first %0d", latency_min, latency_max,
              lat_first));
  expect_true(all_valid(others), "another path lost words");
  for (int p = 0; p < NUM_PATHS; p++)
    expect_true(oor_events[p] == 0, $sformatf("path %0d was alarmed", p));
  expect_true(realigns == 0, $sformatf("%0d realignments", realigns));

  // The moved path alone
  for (int p = 0; p < NUM_PATHS; p++) if (others[p]) line_down(p);
  while ((locked & others) != '0) @(posedge clk);
  clear_counts();
  frames(2);
  track_latency = 1'b0;
  $display("path %0d alone: latency %0d to %0d cycles, first %0d, %0d rows, %0d invalid",
           moved, latency_min, latency_max, lat_first, rows, invalid_rows[moved]);
  expect_true(latency_min >= lat_first - 1 && latency_max <= lat_first + 1, $sformatf(
              "latency %0d to %0d cycles, first %0d", latency_min, latency_max, lat_first));
  expect_true(rows > FRAME_WORDS && invalid_rows[moved] == 0,
              $sformatf("path %0d not valid alone (%0d rows)", moved, rows));
  expect_true(realigns == 0, $sformatf("%0d realignments", realigns));
  expect_true(row_errors == 0, "a wrong word was passed as valid");
endtask

// Minimum latency at r = 1 with a guard of 7 and a watchdog of 1,023 cycles.
// Every line holds its words for 50 to 990 cycles at once, three times, and
// then delivers all of them. No pause reaches the watchdog, so nothing may
// realign and no word may be lost.
task automatic run_common_pause();
  cfg.los_cycles = 10'd1023;
  cfg.guard_words = 8'd7;
  members = all_paths();
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 3 + $urandom_range(8);
  start(all_paths());
  wait_aligned(40);
  frames(2);
  clear_counts();
  realigns = 0;
  for (int i = 0; i < 3; i++) begin
    int length;
    length = $urandom_range(50, 990);
    for (int p = 0; p < NUM_PATHS; p++) quiet_until[p] = now + length;
    cycles(length);
    frames(8);
    $display("common pause %0d of %0d cycles: realignments %0d, invalid rows %p", i, length,
             realigns, invalid_rows);
  end
  expect_true(realigns == 0, $sformatf("%0d realignments after common pauses", realigns));
  expect_true(aligned, "not aligned after the pauses");
  expect_true(all_valid(all_paths()), "a word was lost to the pauses");
  for (int p = 0; p < NUM_PATHS; p++)
  expect_true(oor_events[p] == 0, $sformatf("path %0d was alarmed", p));
  expect_true(row_errors == 0, "a wrong word was passed as valid");
endtask

// Minimum latency at r = 1 with a guard of 7 and line delays of 3 to 11
// cycles. Every line is dark for the watchdog and 232 cycles more, and the far
// end restarts at a frame boundary with a new sequence number. Then the
// receive side alone is reset for 5 to 16 cycles with 12 words of skew. Each
// time the link must be aligned within four frames of the last lock.
task automatic run_align_time();
  int worst;
  int took;
  int rises;
  worst = 0;
  cfg.guard_words = 8'd7;
  members = all_paths();
  for (int p = 0; p < NUM_PATHS; p++) delay[p] = 3 + $urandom_range(8);
  start(all_paths());
  wait_aligned(40);
  frames(2);
  for (int i = 0; i < 12; i++) begin
    rises = aligned_rises;
    if (i < 6) begin
      for (int p = 0; p < NUM_PATHS; p++) line_up[p] = 1'b0;
      for (int p = 0; p < NUM_PATHS; p++) while (ring_count(p) > 0) @(posedge clk);
      cycles(int'(cfg.los_cycles) + 232);
      for (int p = 0; p < NUM_PATHS; p++) delay[p] = 3 + $urandom_range(8);
      do @(negedge clk); while (tx_word != 0);
      restart_seq = tx_seq + 16'd1000;
      restart_pending = 1'b1;
      for (int p = 0; p < NUM_PATHS; p++) line_up[p] = 1'b1;
    end else begin
      for (int p = 0; p < NUM_PATHS; p++) delay[p] = 3 + 12 * p / (NUM_PATHS - 1);
      frames(2);
      rst_n <= 1'b0;
      cycles($urandom_range(5, 16));
      rst_n <= 1'b1;
      have_prev = 1'b0;
    end
    while (aligned_rises == rises) begin
      @(posedge clk);
      if (now > watchdog - 1000) fail("not aligned again");
    end
    took = aligned_cycle - last_lock_cycle;
    if (took > worst) worst = took;
    $display("%s %0d: aligned %0d cycles after the last lock", (i < 6) ? "far-end restart" :
             "receive reset", i, took);
    expect_true(took <= 4 * FRAME_WORDS, $sformatf(
                "aligned %0d cycles after the last lock, four frames are %0d", took,
                4 * FRAME_WORDS));
    frames(4);
  end
  $display("worst alignment after the last lock: %0d cycles", worst);
  expect_true(row_errors == 0, "a wrong word was passed as valid");
endtask

task automatic run_scenario(input string name);
  case (name)
    "deskew_random": run_random();
    "deskew_dr3_window_4096", "deskew_dr3_window_512", "deskew_dr3_window_32": run_window();
    "deskew_dr4_late_standby": run_late_standby();
    "deskew_dr4_early_fixed": run_early_fixed();
    "deskew_dr6_far_restart": run_far_restart();
    "deskew_dr7_relock20": run_relock20();
    "deskew_dr10_restart_bound": run_restart_bound();
    "deskew_r2_2_late_standby_refused": run_late_standby_refused();
    "deskew_r2_4_late_member": run_late_member();
    "deskew_r2_5_offset_on_lock": run_offset_on_lock();
    "deskew_r2_6_slew_down": run_slew_down();
    "deskew_skew_readout", "deskew_skew_readout_8paths": run_skew_readout();
    "deskew_active_members", "deskew_active_members_8paths": run_active_members();
    "deskew_window_edge_4096", "deskew_window_edge_512", "deskew_window_edge_32": run_window_edge();
    "deskew_gap_confirm": run_gap_confirm(GAP_FIXED);
    "deskew_gap_confirm_parity": run_gap_confirm(GAP_PARITY);
    "deskew_gap_hold": run_gap_confirm(GAP_HOLD);
    "deskew_gap_hold_long", "deskew_gap_hold_broken": run_gap_hold();
    "deskew_gap_hold_room": run_gap_hold_room();
    "deskew_gap_lost": run_gap_lost();
    "deskew_parity_member": run_parity_member();
    "deskew_parity_capped_hold": run_dead_member(1'b1);
    "deskew_released_hold": run_dead_member(1'b0);
    "deskew_member_down_no_slew": run_member_down(1'b1);
    "deskew_member_down_no_slew_noparity": run_member_down(1'b0);
    "deskew_parity_relock_hold": run_relock_hold(28, 1'b0);
    "deskew_parity_relock_oor": run_relock_hold(100, 1'b1);
    "deskew_pace_jump": run_pace_jump(1);
    "deskew_pace_jump_ref": run_pace_jump(0);
    "deskew_pace_two": run_pace_two();
    "deskew_pace_alone": run_pace_alone();
    "deskew_hold_room_pause", "deskew_hold_room_past", "deskew_hold_room_past_8paths":
    run_hold_room(1'b0);
    "deskew_hold_room_relock", "deskew_hold_room_relock_past": run_hold_room(1'b1);
    "deskew_ref_dark_fixed", "deskew_ref_dark_fixed_32": run_ref_dark_fixed();
    "deskew_ref_pause_min", "deskew_ref_pause_min_32", "deskew_ref_gap_parity",
    "deskew_ref_gap_parity_32":
    run_ref_pause_min();
    "deskew_fixed_outage_kept", "deskew_fixed_outage_kept_8paths": run_fixed_outage_kept();
    "deskew_fixed_phase": run_fixed_phase();
    "deskew_fixed_realign_pause": run_fixed_realign_pause();
    "deskew_fixed_realign_moved": run_fixed_realign_moved();
    "deskew_fixed_ref_late", "deskew_fixed_ref_early": run_fixed_ref_shift();
    "deskew_relock_offset_held", "deskew_relock_offset_two": run_relock_offset();
    "deskew_seq_back", "deskew_seq_back_32": run_seq_back();
    "deskew_seq_back_split_pair": run_seq_back_split();
    "deskew_seq_jump_fwd", "deskew_seq_jump_fwd_2", "deskew_seq_jump_fwd_5000",
    "deskew_seq_jump_fwd_sweep", "deskew_seq_jump_fwd_fixed_long",
    "deskew_seq_jump_fwd_fixed_short", "deskew_seq_jump_fwd_32", "deskew_seq_jump_fwd_512":
    run_seq_jump_fwd();
    "deskew_dark_early_32", "deskew_dark_early_parity_32", "deskew_dark_early_512":
    run_dark_early();
    "deskew_common_pause_32": run_common_pause();
    "deskew_align_time_32": run_align_time();
    default: fail("unknown test");
  endcase
endtask
