// record shapes sent by the upstream
typedef enum int {
  KindNormal,
  KindMissing,
  KindRepeat,
  KindEarlyLast,
  KindOrder,
  KindIdBeat,
  KindIdOutside,
  KindLate,
  KindAbsent,
  KindWrongId,
  KindWrongIdMissing
} kind_e;

kind_e fault[NumLinks][int];
int wrong_id[NumLinks][int];

function automatic void add_beat(int l, int c, int num, int id, bit last);
  beat_t b;
  b.num = 2'(num);
  b.id = 12'(id);
  b.last = last;
  b.data = {mix32(c * 8 + l + 4), mix32(c * 8 + l)};
  seg.beats[l][c] = b;
endfunction

// one record of link l for slot m, beat 3 nominally at c0 + 4m - 2 - 4 lead + shift
function automatic void send(int l, int m, int lead, int shift = 0);
  kind_e kind;
  int    e;
  int    id;
  kind = fault[l].exists(m) ? fault[l][m] : KindNormal;
  e    = mdl.c0 + 4 * m - 2 - 4 * lead + shift;
  id   = mdl.slot_crossing[m];
  case (kind)
    KindAbsent: return;
    KindLate: e += 4;
    KindIdOutside: id = (id + 1000) % seg.orbit_len;
    KindWrongId, KindWrongIdMissing: id = wrong_id[l][m];
    default: ;
  endcase
  case (kind)
    KindMissing, KindWrongIdMissing: begin
      add_beat(l, e - 3, 0, id, 0);
      add_beat(l, e - 2, 1, id, 0);
      add_beat(l, e, 3, id, 1);
    end
    KindRepeat: begin
      add_beat(l, e - 3, 0, id, 0);
      add_beat(l, e - 2, 1, id, 0);
      add_beat(l, e - 1, 1, id, 0);
      add_beat(l, e, 3, id, 1);
    end
    KindEarlyLast: begin
      add_beat(l, e - 3, 0, id, 0);
      add_beat(l, e - 2, 1, id, 1);
    end
    KindOrder: begin
      add_beat(l, e - 3, 0, id, 0);
      add_beat(l, e - 2, 2, id, 0);
      add_beat(l, e - 1, 1, id, 0);
      add_beat(l, e, 3, id, 1);
    end
    KindIdBeat: begin
      add_beat(l, e - 3, 0, id, 0);
      add_beat(l, e - 2, 1, id, 0);
      add_beat(l, e - 1, 2, (id + 1) % seg.orbit_len, 0);
      add_beat(l, e, 3, id, 1);
    end
    default: begin
      for (int b = 0; b < 4; b++) add_beat(l, e - 3 + b, b, id, b == 3);
    end
  endcase
endfunction

function automatic bit in_window(int m);
  return mdl.slot_window.exists(m) && mdl.slot_window[m];
endfunction

function automatic void stream(int l, int lead, int first, int last, int shift = 0);
  for (int m = first; m <= last; m++) begin
    if (!in_window(m)) send(l, m, lead, shift);
  end
endfunction

// a fresh segment starting a few cycles from now, run start by a hardware resync
function automatic void new_segment(int length = 60000, int delay = ResyncDelayDefault);
  seg = new;
  mdl = new;
  foreach (fault[l]) fault[l].delete();
  seg.delay = delay;
  seg.enable_at = cur + 5;
  seg.hw_resync(seg.enable_at + 10);
  seg.end_at = seg.enable_at + length;
endfunction

// end the segment right after the read of slot m
function automatic void end_after_slot(int m);
  seg.end_at = mdl.c0 + 4 * m + 1;
endfunction

function automatic void expect_event(int m, int cause, int link_err);
  int c;
  c = mdl.c0 + 4 * m + 1;
  checks++;
  if (!mdl.events.exists(c)) begin
    fail($sformatf("scenario: no event for slot %0d", m));
  end else begin
    check_eq($sformatf("scenario cause of slot %0d", m), mdl.events[c].cause, cause);
    check_eq($sformatf("scenario link_err of slot %0d", m), mdl.events[c].link_err, link_err);
  end
endfunction

task automatic test_faults();
  new_segment();
  seg.model_ok_random = 1'b0;
  mdl.schedule(seg);
  fault[0][20] = KindMissing;
  fault[1][24] = KindRepeat;
  fault[2][28] = KindEarlyLast;
  fault[0][32] = KindOrder;
  fault[1][36] = KindIdBeat;
  fault[2][40] = KindIdOutside;
  fault[0][44] = KindLate;
  fault[0][45] = KindAbsent;
  for (int m = 50; m <= 54; m++) fault[1][m] = KindAbsent;
  stream(0, 0, 0, 200);
  stream(1, 0, 0, 200);
  stream(2, 0, 0, 200);
  // link 3 moves from lead 1 to lead 0, so it relocks
  stream(3, 1, 0, 99);
  stream(3, 0, 100, 200);
  end_after_slot(200);
  mdl.evaluate(seg);
  expect_event(19, 0, 0);
  expect_event(20, 1, 1);
  expect_event(44, 2, 1);
  expect_event(45, 4, 1);
  expect_event(40, 8, 4);
  expect_event(52, 2, 2);
  run_segment();
  clear_status();
endtask

task automatic test_disabled();
  new_segment();
  mdl.schedule(seg);
  seg.link_en = 4'b1011;
  for (int m = 0; m <= 2; m++) fault[1][m] = KindIdOutside;
  for (int m = 0; m <= 150; m++) fault[2][m] = KindRepeat;
  stream(0, 0, 0, 150);
  stream(1, 1, 0, 150);
  stream(2, 0, 0, 150);
  end_after_slot(150);
  mdl.evaluate(seg);
  run_segment();
  check_eq("unlocked drops", mdl.count[1], 3);
  clear_status();
endtask

task automatic test_orbit3561();
  int last;
  // a lead-3 record for crossing 0 must start after the run-start resync, or it is flagged
  new_segment(60000, 20);
  seg.orbit_len = 3561;
  seg.model_ok_random = 1'b0;
  no_error_expected = 1'b1;
  mdl.schedule(seg);
  last = 3 * 3561 + 40;
  for (int l = 0; l < NumLinks; l++) stream(l, l, 0, last);
  end_after_slot(last);
  mdl.evaluate(seg);
  check_eq("orbit wraps", mdl.slot_orbit[last], 3);
  run_segment();
endtask

task automatic test_resync_early();
  int t;
  new_segment(60000, 30);
  mdl.schedule(seg);
  seg.hw_resync(mdl.c0 + 4 * 100 + 1);
  t = mdl.c0 + 4 * 250 + 3;
  seg.software_resync(t);
  seg.hw_resync(t + 9);
  mdl.schedule(seg);
  for (int l = 0; l < NumLinks; l++) stream(l, l, 0, 400);
  end_after_slot(400);
  mdl.evaluate(seg);
  // restart at the first slot start at or after t + 30, the second one replaced the first
  check_eq("first restart", mdl.slot_restart[108], 1);
  check_eq("replaced restart", mdl.slot_restart[259], 0);
  check_eq("second restart", mdl.slot_restart[261], 1);
  run_segment();
endtask

// every link at lead 3 with the smallest accepted resync delay: only the records in progress at
// the pulse are flagged, and the first records of the new numbering land in their slots
task automatic test_lead3_min_delay();
  int t;
  int restart;
  new_segment(60000, ResyncDelayMin);
  seg.model_ok_random = 1'b0;
  mdl.schedule(seg);
  t = mdl.c0 + 4 * 150 + 2;
  seg.hw_resync(t);
  mdl.schedule(seg);
  for (int l = 0; l < NumLinks; l++) stream(l, 3, 10, 300);
  end_after_slot(300);
  mdl.evaluate(seg);
  restart = 155;
  check_eq("scenario: restart slot", mdl.slot_restart[restart], 1);
  // the record of slot 154 is read at slot 151 and ends on t, so it is the one in progress
  for (int m = 20; m <= 300; m++) begin
    if (m != 154) expect_event(m, 0, 0);
  end
  expect_event(154, 16, 15);
  run_segment();
endtask

task automatic test_resync_ambiguous();
  int target;
  new_segment();
  seg.orbit_len = 16;
  seg.link_en   = 4'b0011;
  mdl.schedule(seg);
  target = 114;
  seg.software_resync(mdl.c0 + 4 * target - 21);
  mdl.schedule(seg);
  check_eq("old crossing 0", mdl.slot_crossing[target-2], 0);
  check_eq("old crossing 1", mdl.slot_crossing[target-1], 1);
  check_eq("new crossing 0", mdl.slot_crossing[target], 0);
  stream(0, 0, 0, 200);
  stream(1, 2, 0, 200);
  end_after_slot(200);
  seg.model_ok_random = 1'b0;
  mdl.evaluate(seg);
  expect_event(target - 2, 0, 0);
  expect_event(target - 1, 0, 0);
  expect_event(target, 0, 0);
  expect_event(target + 1, 0, 0);
  expect_event(target + 2, 0, 0);
  run_segment();
endtask

task automatic test_wrong_id();
  new_segment();
  seg.model_ok_random = 1'b0;
  mdl.schedule(seg);
  fault[1][102] = KindWrongId;
  wrong_id[1][102] = 101;
  stream(0, 0, 0, 150);
  stream(1, 2, 0, 150);
  stream(2, 0, 0, 150);
  stream(3, 0, 0, 150);
  end_after_slot(150);
  mdl.evaluate(seg);
  expect_event(101, 0, 0);
  expect_event(102, 8, 2);
  run_segment();
endtask

task automatic test_all_faulty();
  new_segment();
  seg.model_ok_random = 1'b0;
  mdl.schedule(seg);
  for (int l = 0; l < NumLinks; l++) begin
    fault[l][30] = KindMissing;
    fault[l][31] = KindAbsent;
  end
  for (int l = 0; l < NumLinks; l++) stream(l, l, 0, 60);
  end_after_slot(60);
  mdl.evaluate(seg);
  expect_event(30, 1, 15);
  expect_event(31, 2, 15);
  run_segment();
endtask

task automatic test_single_link();
  new_segment();
  seg.model_ok_random = 1'b0;
  seg.link_en = 4'b0001;
  mdl.schedule(seg);
  fault[0][30] = KindAbsent;
  fault[0][40] = KindIdOutside;
  fault[0][50] = KindEarlyLast;
  stream(0, 0, 0, 70);
  end_after_slot(70);
  mdl.evaluate(seg);
  expect_event(30, 2, 1);
  expect_event(40, 8, 1);
  expect_event(50, 1, 1);
  run_segment();
endtask

task automatic test_quiet();
  int stray;
  new_segment();
  seg.orbit_len = 64;
  seg.quiet_start = 58;
  seg.quiet_len = 10;
  seg.model_ok_random = 1'b0;
  mdl.schedule(seg);
  for (int l = 0; l < NumLinks; l++) stream(l, l, 0, 300);
  // one record inside the window makes that slot an errored event
  stray = 64 + 60;
  send(2, stray, 2);
  end_after_slot(300);
  mdl.evaluate(seg);
  expect_event(stray, 2, 11);
  checks++;
  if (mdl.events.exists(mdl.c0 + 4 * 59 + 1)) fail("scenario: event inside the window");
  run_segment();
  // a window that is not clipped, after a reset so that the error counters start from 0
  reset_block(3);
  new_segment();
  seg.orbit_len   = 64;
  seg.quiet_start = 10;
  seg.quiet_len   = 20;
  mdl.schedule(seg);
  for (int l = 0; l < NumLinks; l++) stream(l, 0, 0, 200);
  end_after_slot(200);
  mdl.evaluate(seg);
  run_segment();
endtask

task automatic test_reset_traffic();
  int release_at;
  new_segment();
  mdl.schedule(seg);
  for (int l = 0; l < NumLinks; l++) stream(l, l, 0, 100);
  seg.end_at = mdl.c0 + 4 * 60 + 1;
  seg.disable_at_end = 1'b0;
  mdl.evaluate(seg);
  run_segment();
  reset_block(5);
  // a full record starting in the first cycle after reset is taken and discarded
  release_at = cur + 1;
  new_segment();
  mdl.schedule(seg);
  for (int b = 0; b < 4; b++) add_beat(0, release_at + b, b, 7, b == 3);
  for (int l = 0; l < NumLinks; l++) stream(l, l, 0, 80);
  end_after_slot(80);
  mdl.evaluate(seg);
  run_segment();
  check_eq("beat after reset discarded", err_count[0], mdl.count[0]);
endtask

task automatic test_reset_phase();
  int base;
  for (int k = 0; k < 4; k++) begin
    reset_block(3 + k);
    seg = new;
    mdl = new;
    foreach (fault[l]) fault[l].delete();
    // upstream framing is fixed to absolute cycles, reset release moves by k
    base = ((cur + 24) / 4) * 4;
    seg.enable_at = cur + 4;
    seg.hw_resync(base - 16);
    seg.end_at = base + 400;
    seg.model_ok_random = 1'b0;
    mdl.schedule(seg);
    for (int l = 0; l < NumLinks; l++) stream(l, 0, 0, 80);
    end_after_slot(80);
    mdl.evaluate(seg);
    latency_expected = 3;
    check_eq("calibrated beat 3 phase", mdl.beat3_phase[0], 2);
    run_segment();
  end
endtask

// playback over a range of slots: live records are read and dropped, entries become events
task automatic test_playback();
  int first_m;
  int last_m;
  int stray;
  int replayed;
  new_segment();
  seg.orbit_len   = 64;
  seg.quiet_start = 20;
  seg.quiet_len   = 8;
  mdl.schedule(seg);
  first_m = 60;
  last_m  = 130;
  stray   = first_m;
  while (!in_window(stray)) stray++;
  fault[0][70] = KindMissing;
  fault[3][75] = KindAbsent;
  for (int l = 0; l < NumLinks; l++) stream(l, l, 0, 200);
  send(1, stray, 1);
  end_after_slot(200);
  mdl.evaluate(seg);
  pb_active_plan.delete();
  pb_plan.delete();
  replayed = 0;
  for (int m = first_m; m <= last_m; m++) begin
    int rc;
    rc = mdl.c0 + 4 * m;
    for (int c = rc; c < rc + 4; c++) pb_active_plan[c] = 1'b1;
    mdl.events.delete(rc + 1);
    if (!in_window(m) && (m % 5 != 0)) begin
      replay_t    p;
      expected_t  e;
      err_cause_t cause;
      for (int k = 0; k < PayloadWidth / 32; k++) p.payload[32*k+:32] = mix32(m * 64 + k);
      p.cause = err_cause_t'(mix32(m) % 64);
      p.link_err = link_mask_t'(mix32(m + 7));
      pb_plan[rc] = p;
      cause = p.cause;
      cause.model = cause.model || !mdl.model_ok_at(seg, rc - 1);
      e = '{default: 0};
      e.payload = p.payload;
      e.crossing = mdl.slot_crossing[m];
      e.orbit_lsb = mdl.slot_orbit[m] % 16;
      e.cause = int'(cause);
      e.link_err = p.link_err;
      e.epoch = mdl.epoch_at(rc - 1);
      e.last_beat3 = rc;
      e.playback = 1'b1;
      mdl.events[rc+1] = e;
      replayed++;
    end
  end
  checks++;
  if (replayed < 40) fail("scenario: too few replayed slots");
  run_segment();
  pb_active_plan.delete();
  pb_plan.delete();
endtask

// one flagged record per cycle on every link until LINK_ERRORS saturates, then clean traffic
task automatic test_err_saturate();
  int burst_first;
  int burst_last;
  int resume;
  new_segment(75000);
  seg.model_ok_random = 1'b0;
  mdl.schedule(seg);
  for (int l = 0; l < NumLinks; l++) stream(l, l, 0, 20);
  // single beats with tlast, half of them with the crossing of their slot and half with any
  burst_first = mdl.c0 + 4 * 21;
  burst_last = burst_first + 65600;
  for (int c = burst_first; c <= burst_last; c++) begin
    for (int l = 0; l < NumLinks; l++) begin
      int m;
      int id;
      m  = floor4(c + 2 - mdl.c0 + 3) + l;
      id = (c % 2 == 0) ? mdl.slot_crossing[m] : int'(mix32(c * 4 + l) % seg.orbit_len);
      add_beat(l, c, 0, id, 1'b1);
    end
  end
  resume = floor4(burst_last - mdl.c0) + 8;
  for (int l = 0; l < NumLinks; l++) stream(l, l, resume, resume + 40);
  end_after_slot(resume + 40);
  mdl.evaluate(seg);
  for (int l = 0; l < NumLinks; l++) begin
    check_eq($sformatf("scenario: link %0d saturates", l), mdl.count[l], 65535);
    saturated_seen[l] = 1'b0;
  end
  expect_event(resume + 10, 0, 0);
  run_segment();
  for (int l = 0; l < NumLinks; l++) begin
    check_eq($sformatf("link %0d reached 65535 at its cycle", l), saturated_seen[l], 1);
  end
  // the sticky bits clear, the count stays until a reset
  clear_status();
  for (int l = 0; l < NumLinks; l++) check_eq("count after a status clear", err_count[l], 65535);
  reset_block(3);
  for (int l = 0; l < NumLinks; l++) check_eq("count after reset", err_count[l], 0);
endtask

// A second resync before the scheduled restart replaces it, after records of the replaced
// numbering were written: those records meet a slot of the other numbering at the read.
task automatic test_read_misaligned();
  int restart;
  int replaced;
  int t2;
  new_segment(20000, 20);
  seg.orbit_len = 64;
  seg.model_ok_random = 1'b0;
  mdl.schedule(seg);
  restart = 150;
  seg.software_resync(mdl.c0 + 4 * restart - 21);
  t2 = mdl.c0 + 4 * restart - 3;
  seg.hw_resync(t2);
  mdl.schedule(seg);
  replaced = restart + 5;
  check_eq("scenario: replaced restart", mdl.slot_restart[restart], 0);
  check_eq("scenario: new restart", mdl.slot_restart[replaced], 1);
  // records that start before t2 carry the numbering of the first restart
  for (int l = 0; l < NumLinks; l++) begin
    for (int m = restart; m <= restart + l; m++) begin
      fault[l][m] = KindWrongId;
      wrong_id[l][m] = m - restart;
    end
    stream(l, l, 0, 300);
  end
  end_after_slot(300);
  mdl.evaluate(seg);
  expect_event(restart - 1, 0, 0);
  expect_event(restart, 8'h18, 4'hF);
  expect_event(restart + 1, 8'h18, 4'hE);
  expect_event(restart + 2, 8'h18, 4'hC);
  expect_event(restart + 3, 8'h18, 4'h8);
  expect_event(restart + 4, 0, 0);
  expect_event(replaced, 0, 0);
  run_segment();
endtask

// a record written with a framing flag before the restart is replaced still reads as misaligned
task automatic test_read_misaligned_flagged();
  int restart;
  int replaced;
  int t2;
  new_segment(20000, 20);
  seg.orbit_len = 64;
  seg.link_en = 4'b1000;
  seg.model_ok_random = 1'b0;
  mdl.schedule(seg);
  restart = 150;
  seg.software_resync(mdl.c0 + 4 * restart - 21);
  t2 = mdl.c0 + 4 * restart - 3;
  seg.hw_resync(t2);
  mdl.schedule(seg);
  replaced = restart + 5;
  check_eq("scenario: replaced restart", mdl.slot_restart[restart], 0);
  check_eq("scenario: new restart", mdl.slot_restart[replaced], 1);
  for (int m = restart; m <= restart + 3; m++) begin
    fault[3][m] = KindWrongId;
    wrong_id[3][m] = m - restart;
  end
  fault[3][restart+1] = KindWrongIdMissing;
  stream(3, 3, 0, 300);
  end_after_slot(300);
  mdl.evaluate(seg);
  expect_event(restart, 8'h08, 4'h8);
  expect_event(restart + 1, 8'h09, 4'h8);
  expect_event(restart + 2, 8'h08, 4'h8);
  expect_event(restart + 3, 8'h18, 4'h8);
  expect_event(restart + 4, 0, 0);
  run_segment();
endtask

// a relock counts records that match one slot at the new lead, flagged or not
task automatic test_relock_flagged();
  new_segment();
  seg.model_ok_random = 1'b0;
  mdl.schedule(seg);
  stream(0, 0, 0, 150);
  stream(1, 1, 0, 150);
  stream(3, 0, 0, 150);
  stream(2, 2, 0, 99);
  fault[2][101] = KindMissing;
  fault[2][102] = KindIdBeat;
  stream(2, 0, 100, 150);
  end_after_slot(150);
  mdl.evaluate(seg);
  check_eq("scenario: relocked", mdl.lead[2], 0);
  // the flagged records 101 and 102 restart the count, so the link relocks at record 106
  expect_event(102, 8, 4);
  expect_event(103, 9, 4);
  expect_event(104, 9, 4);
  expect_event(105, 8, 4);
  // records 106 and 107 replace records 104 and 105, written at the old lead
  expect_event(106, 1, 4);
  expect_event(107, 1, 4);
  expect_event(108, 0, 0);
  run_segment();
endtask

// back-to-back records before the run start, each link's last one ending near the resync cycle
// t: on beat 3 in cycles t - 1 to t + 2, then closed by a beat 0 one cycle after the same ends
task automatic test_run_start_end();
  for (int closed = 0; closed < 2; closed++) begin
    int t;
    int spacing;
    if (closed != 0) reset_block(3);
    new_segment();
    seg.model_ok_random = 1'b0;
    mdl.schedule(seg);
    t = seg.resyncs[0];
    spacing = (closed != 0) ? 3 : 4;
    for (int l = 0; l < NumLinks; l++) begin
      int last_end;
      last_end = t - 1 + l;
      for (int e = last_end; e - spacing + 1 > seg.enable_at; e -= spacing) begin
        for (int b = 0; b < spacing; b++) begin
          add_beat(l, e - spacing + 1 + b, b, 1000 + (e % 64), b == 3);
        end
      end
      // the beat 0 that closes the last record opens one that ends before slot 0
      if (closed != 0) begin
        add_beat(l, last_end + 1, 0, 2000, 0);
        add_beat(l, last_end + 2, 1, 2000, 0);
      end
      stream(l, 0, 0, 100);
    end
    end_after_slot(100);
    mdl.evaluate(seg);
    // records that end after t are dropped, plus the partial one behind the closing beat 0
    for (int l = 0; l < NumLinks; l++) begin
      check_eq($sformatf("scenario: link %0d drops", l), mdl.count[l], (l >= 2) + closed);
    end
    expect_event(1, 0, 0);
    run_segment();
  end
endtask

// a beat 3 in the cycle of the run-start resync or before it leaves the beat-3 phase alone
task automatic test_run_start_beat3();
  int t;
  new_segment();
  seg.model_ok_random = 1'b0;
  seg.link_en = 4'b1000;
  mdl.schedule(seg);
  t = seg.resyncs[0];
  add_beat(0, t, 3, 5, 1);
  add_beat(1, t - 1, 3, 5, 1);
  add_beat(2, t + 1, 3, 5, 1);
  stream(3, 0, 0, 40);
  end_after_slot(40);
  mdl.evaluate(seg);
  check_eq("scenario: beat 3 in t", mdl.beat3_phase[0], -1);
  check_eq("scenario: beat 3 before t", mdl.beat3_phase[1], -1);
  check_eq("scenario: beat 3 after t", mdl.beat3_phase[2], (t + 1 - mdl.c0) & 3);
  check_eq("scenario: from reset", from_reset, 1);
  run_segment();
endtask

// status clears one cycle before, in and after the cycle a flag is set, and a flag set again
// right after its clear
task automatic test_status_clear_cycle();
  int set_at[NumLinks];
  int again_at;
  new_segment();
  seg.model_ok_random = 1'b0;
  mdl.schedule(seg);
  fault[0][30] = KindMissing;
  fault[1][40] = KindMissing;
  fault[2][50] = KindMissing;
  fault[3][30] = KindMissing;
  fault[3][60] = KindMissing;
  for (int l = 0; l < NumLinks; l++) stream(l, l, 0, 100);
  end_after_slot(100);
  mdl.evaluate(seg);
  for (int l = 0; l < NumLinks; l++) set_at[l] = mdl.status_points[l][0].cycle;
  again_at = mdl.status_points[3][1].cycle;
  seg.clear_at[0][set_at[0]-1] = 5'h1F;
  seg.clear_at[1][set_at[1]] = 5'h1F;
  seg.clear_at[2][set_at[2]+1] = 5'h1F;
  seg.clear_at[3][again_at-1] = 5'h1F;
  mdl.evaluate(seg);
  check_eq("scenario: set after the clear", mdl.sticky[0], 5'h02);
  check_eq("scenario: set in the clear cycle", mdl.sticky[1], 5'h02);
  check_eq("scenario: set before the clear", mdl.sticky[2], 5'h00);
  check_eq("scenario: set again after the clear", mdl.sticky[3], 5'h02);
  check_eq("scenario: pulse after the clear", mdl.pulse_cycles.exists(again_at), 1);
  run_segment();
endtask

function automatic string before_word(bit was_set);
  if (was_set) return "set";
  return "clear";
endfunction

function automatic string cycle_name(int offset);
  if (offset < 0) return $sformatf("A%0d", offset);
  return $sformatf("A+%0d", offset);
endfunction

function automatic bit listed(const ref int cycles[$], input int c);
  foreach (cycles[i]) if (cycles[i] == c) return 1'b1;
  return 1'b0;
endfunction

// One sticky flag of one link and LINK_ERROR by the interface rule, from the cycles in which the
// link sets the flag and the access cycles of its clears. In cycle c the flag shows the value it
// had before c. A clear in c removes it from c + 1 unless the flag is set in c, and a set in c
// that does not find the flag kept by the clear of c raises LINK_ERROR in c + 1.
function automatic void flag_rule(const ref int sets[$], const ref int clears[$], input int first,
                                  input int last, ref bit shown[int], ref bit raised[int]);
  bit flag;
  flag = 1'b0;
  for (int c = first; c <= last; c++) begin
    bit kept;
    bit set_now;
    set_now = listed(sets, c);
    kept = flag && !listed(clears, c);
    shown[c] = flag;
    if (set_now && !kept) raised[c+1] = 1'b1;
    flag = kept || set_now;
  end
endfunction

// A missing-beat flag set one cycle before, in and one cycle after the access cycle A of its
// clear, first with the flag clear and then with it set by an earlier record, against the rule
// in every cycle of the run. The sticky bits and LINK_ERROR follow the unit, the register read
// is left to the csr bench.
task automatic test_status_clear_set();
  int offset_clear[NumLinks] = '{-1, 0, 1, 1};
  int offset_set[NumLinks] = '{-1, 0, 1, 0};
  int sets[NumLinks][$];
  int clears[NumLinks][$];
  bit shown[NumLinks][int];
  bit raised[int];
  new_segment();
  seg.model_ok_random = 1'b0;
  mdl.schedule(seg);
  for (int l = 0; l < NumLinks; l++) begin
    fault[l][30] = KindMissing;
    fault[l][50] = KindMissing;
    fault[l][70] = KindMissing;
    stream(l, l, 0, 100);
  end
  end_after_slot(100);
  mdl.evaluate(seg);

  // the cycles of the three sets, then clears placed around the first and the third
  for (int l = 0; l < NumLinks; l++) begin
    check_eq($sformatf("scenario: link %0d flag sets", l), mdl.status_points[l].size(), 3);
    foreach (mdl.status_points[l][i]) begin
      check_eq($sformatf("scenario: link %0d set %0d flags", l, i), mdl.status_points[l][i].sticky,
               5'h02);
      sets[l].push_back(mdl.status_points[l][i].cycle);
    end
    if (sets[l].size() == 3) begin
      clears[l].push_back(sets[l][0] - offset_clear[l]);
      clears[l].push_back(sets[l][2] - offset_set[l]);
    end
    foreach (clears[l][i]) seg.clear_at[l][clears[l][i]] = 5'h02;
  end
  mdl.evaluate(seg);
  for (int l = 0; l < NumLinks; l++) begin
    flag_rule(sets[l], clears[l], seg.enable_at + 1, seg.end_at, shown[l], raised);
  end
  run_segment();

  // every cycle of the run
  for (int c = seg.enable_at + 2; c <= seg.end_at; c++) begin
    for (int l = 0; l < NumLinks; l++) begin
      check_eq($sformatf("link %0d missing-beat flag in cycle %0d", l, c),
               sticky_seen[l][c][FlagMissing], shown[l][c]);
    end
    check_eq($sformatf("link_error in cycle %0d", c), link_error_seen[c], raised.exists(c));
  end

  // the cases as the rule states them
  for (int l = 0; l < NumLinks; l++) begin
    foreach (clears[l][k]) begin
      int    a;
      int    offset;
      bit    was_set;
      string what;
      a = clears[l][k];
      offset = (k == 0) ? offset_clear[l] : offset_set[l];
      was_set = k == 1;
      what = $sformatf("link %0d, flag %0s before, set in %0s", l, before_word(was_set),
                       cycle_name(offset));
      check_eq({what, ": flag before the clear"}, sticky_seen[l][a][FlagMissing],
               was_set || offset < 0);
      check_eq({what, ": flag after the clear"}, sticky_seen[l][a+2][FlagMissing], offset >= 0);
      for (int d = -1; d <= 3; d++) begin
        check_eq($sformatf("%s: link_error in %0s", what, cycle_name(d)), link_error_seen[a+d],
                 (offset >= 0 || !was_set) && d == offset + 1);
      end
    end
  end
endtask
