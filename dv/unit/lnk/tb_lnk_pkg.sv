package tb_lnk_pkg;
  import nb_pkg::*;

  localparam int NumLinks = ObjLinks;
  localparam int LinkWidth = ObjLinkWidth;

  typedef struct {
    bit [1:0]           num;
    bit [11:0]          id;
    bit                 last;
    bit [LinkWidth-1:0] data;
  } beat_t;

  typedef struct {
    payload_t payload;
    int       crossing;
    int       orbit_lsb;
    int       cause;
    int       link_err;
    int       epoch;
    int       last_beat3;
    bit       playback;
    bit       seen;
  } expected_t;

  // one playback entry offered in a read cycle
  typedef struct {
    payload_t   payload;
    err_cause_t cause;
    link_mask_t link_err;
  } replay_t;

  typedef struct {
    int                      first;
    int                      end_cycle;
    bit [11:0]               id;
    bit [3:0]                mask;
    bit                      framing;
    bit                      resync;
    bit [3:0][LinkWidth-1:0] data;
    bit [4:0]                flags;
  } record_t;

  // status and flag bit positions, as in the link status register
  localparam int FlagFraming = 0;
  localparam int FlagMissing = 1;
  localparam int FlagMisaligned = 2;
  localparam int FlagLate = 3;
  localparam int FlagResync = 4;

  function automatic int unsigned mix32(int unsigned x);
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    x = x * 32'h9E3779B1;
    x ^= x >> 15;
    return x;
  endfunction

  function automatic int floor4(int x);
    return (x >= 0) ? x / 4 : -((-x + 3) / 4);
  endfunction

  function automatic int mod4(int x);
    return x - 4 * floor4(x);
  endfunction

  // one run between reset or enable and disable or reset
  class segment;
    int    enable_at;
    int    end_at;
    int    check_end;
    bit    disable_at_end = 1'b1;
    bit    enable_at_end = 1'b1;
    int    orbit_len = OrbitLenDefault;
    int    delay = ResyncDelayDefault;
    int    quiet_start = 0;
    int    quiet_len = 0;
    bit    [3:0] link_en = 4'hF;
    bit    model_ok_random = 1'b1;
    int    resyncs[$];
    bit    hw_resync_level[int];
    bit    sw_resync[int];
    beat_t beats[NumLinks][int];
    int    t0 = -1;

    function void hw_resync(int t);
      resyncs.push_back(t);
      hw_resync_level[t]   = 1'b1;
      hw_resync_level[t+1] = 1'b1;
    endfunction

    function void software_resync(int t);
      resyncs.push_back(t);
      sw_resync[t] = 1'b1;
    endfunction
  endclass

  // transaction model of the slot timing, link alignment and event read
  class lnk_model;
    int              c0;
    int              first_slot;
    int              last_slot;
    int              start;
    int              slot_crossing[int];
    int              slot_orbit[int];
    bit              slot_restart[int];
    expected_t       events[int];
    bit              pulse_cycles[int];
    bit        [4:0] sticky             [NumLinks];
    int              count              [NumLinks];
    bit              locked             [NumLinks];
    int              lead               [NumLinks];
    int              beat3_phase        [NumLinks];
    int              errored;
    record_t         slot_record        [NumLinks][int];

    function bit model_ok_at(segment seg, int cycle);
      return seg.model_ok_random ? ((mix32(cycle) & 7) != 0) : 1'b1;
    endfunction

    function int epoch_at(int cycle);
      return (cycle / 37) % 256;
    endfunction

    function bit slot_known(int m);
      return (m >= first_slot) && slot_crossing.exists(m);
    endfunction

    // crossings of every slot from the resync plan
    function void schedule(segment seg);
      int d;
      int later[$];
      int restarts[$];
      int pending;
      int x;
      int orbit;
      int delay_round;
      d = (seg.delay < ResyncDelayMin) ? ResyncDelayMin : seg.delay;
      seg.resyncs.sort();
      seg.t0 = -1;
      foreach (seg.resyncs[i]) begin
        if (seg.resyncs[i] >= seg.enable_at && seg.resyncs[i] < seg.end_at) begin
          if (seg.t0 < 0) seg.t0 = seg.resyncs[i];
          else later.push_back(seg.resyncs[i]);
        end
      end
      slot_crossing.delete();
      slot_orbit.delete();
      slot_restart.delete();
      if (seg.t0 < 0) return;
      c0 = seg.t0 + d;
      start = c0;
      pending = -1;
      foreach (later[i]) begin
        // first slot start at or after t + d
        delay_round = later[i] + d;
        delay_round = c0 + 4 * floor4(delay_round - c0 + 3);
        if (later[i] < start) begin
          start = delay_round;
          continue;
        end
        if (pending >= 0 && pending <= later[i]) begin
          restarts.push_back(pending);
          pending = -1;
        end
        pending = delay_round;
      end
      if (pending >= 0) restarts.push_back(pending);
      first_slot = (start - c0) / 4;
      last_slot = floor4(seg.end_at - c0) + 8;
      x = 0;
      orbit = 0;
      for (int m = first_slot; m <= last_slot; m++) begin
        bit is_restart;
        is_restart = (m == first_slot);
        foreach (restarts[i]) if (restarts[i] == c0 + 4 * m) is_restart = 1'b1;
        if (is_restart) begin
          x = 0;
          orbit = 0;
        end else if (x == seg.orbit_len - 1) begin
          x = 0;
          orbit++;
        end else begin
          x++;
        end
        slot_crossing[m] = x;
        slot_orbit[m] = orbit;
        slot_restart[m] = is_restart;
      end
    endfunction

    // framing: beats of one link into records
    function void frame(segment seg, int l, ref record_t records[$]);
      record_t rec;
      bit open;
      int previous;
      open = 1'b0;
      previous = 0;
      records.delete();
      foreach (seg.beats[l][c]) begin
        beat_t b;
        bit start;
        if (c < seg.enable_at || c >= seg.end_at) continue;
        b = seg.beats[l][c];
        if (b.num == 0 && open) begin
          rec.end_cycle = c - 1;
          records.push_back(rec);
          open = 1'b0;
        end
        start = (b.num == 0) || !open;
        if (start) begin
          rec = '{default: 0};
          rec.first = c;
          rec.id = b.id;
          rec.mask = 4'(1 << b.num);
          rec.framing = b.last != (b.num == 3);
        end else begin
          rec.framing |= (b.last != (b.num == 3)) || (b.num <= previous) || (b.id != rec.id);
          rec.mask |= 4'(1 << b.num);
        end
        rec.data[b.num] = b.data;
        rec.end_cycle = c;
        previous = b.num;
        if (b.last || b.num == 3) begin
          records.push_back(rec);
          open = 1'b0;
        end else begin
          open = 1'b1;
        end
      end
      foreach (records[i]) begin
        foreach (seg.resyncs[j]) begin
          if (seg.resyncs[j] >= seg.enable_at && seg.resyncs[j] < seg.end_at
              && records[i].first < seg.resyncs[j] && seg.resyncs[j] <= records[i].end_cycle) begin
            records[i].resync = 1'b1;
          end
        end
      end
    endfunction

    function void note_status(int l, int w, bit [4:0] flags, bit counted);
      if ((sticky[l] & flags) != flags) pulse_cycles[w] = 1'b1;
      sticky[l] |= flags;
      if (counted) count[l]++;
    endfunction

    function void place(int l, int m, record_t rec, bit [4:0] flags, int w);
      if (slot_record[l].exists(m)) flags[FlagFraming] = 1'b1;
      rec.flags = flags;
      slot_record[l][m] = rec;
      note_status(l, w, flags, flags != 0);
    endfunction

    function void align(segment seg, int l, record_t records[$]);
      int cand_lead;
      int cand_count;
      cand_lead  = 0;
      cand_count = 0;
      foreach (records[i]) begin
        record_t rec;
        int w;
        int mr;
        bit [3:0] match;
        bit late;
        bit clean;
        bit single;
        int ml;
        bit [4:0] flags;
        rec = records[i];
        w   = rec.end_cycle + 1;
        if (w <= seg.t0 || w >= seg.end_at) continue;
        mr = floor4(rec.end_cycle + 2 - c0 + 3);
        ml = 0;
        for (int k = 0; k < 4; k++) begin
          match[k] = slot_known(mr + k) && slot_crossing[mr+k] == rec.id;
          if (match[k]) ml = k;
        end
        late = 1'b0;
        for (int j = 1; j <= 3; j++) begin
          late |= slot_known(mr - j) && slot_crossing[mr-j] == rec.id;
        end
        single = $countones(match) == 1;
        clean = !rec.framing && rec.mask == 4'hF && !rec.resync;
        flags = '0;
        flags[FlagFraming] = rec.framing;
        flags[FlagMissing] = rec.mask != 4'hF;
        flags[FlagResync] = rec.resync;
        if (!locked[l]) begin
          cand_count = 0;
          if (single) begin
            place(l, mr + ml, rec, flags, w);
            if (clean) begin
              locked[l] = 1'b1;
              lead[l]   = ml;
            end
          end else begin
            flags[FlagMisaligned] = 1'b1;
            note_status(l, w, flags, 1'b1);
          end
        end else begin
          bit candidate;
          candidate = clean && single && ml != lead[l];
          if (candidate && cand_lead == ml && cand_count == LockCount - 1) begin
            lead[l] = ml;
            cand_count = 0;
            place(l, mr + ml, rec, flags, w);
          end else begin
            if (!match[lead[l]]) begin
              if (late) flags[FlagLate] = 1'b1;
              else flags[FlagMisaligned] = 1'b1;
            end
            place(l, mr + lead[l], rec, flags, w);
            if (candidate) begin
              if (cand_count != 0 && cand_lead == ml) cand_count++;
              else begin
                cand_lead  = ml;
                cand_count = 1;
              end
            end else begin
              cand_count = 0;
            end
          end
        end
      end
    endfunction

    function void evaluate(segment seg);
      record_t records[$];
      int wend;
      schedule(seg);
      events.delete();
      pulse_cycles.delete();
      errored = 0;
      for (int l = 0; l < NumLinks; l++) begin
        sticky[l] = '0;
        count[l] = 0;
        locked[l] = 1'b0;
        lead[l] = 0;
        beat3_phase[l] = -1;
        slot_record[l].delete();
        foreach (seg.beats[l][c]) begin
          if (seg.beats[l][c].num == 3 && c <= seg.end_at) begin
            beat3_phase[l] = (seg.t0 >= 0 && c > seg.t0) ? mod4(c - c0) : -1;
          end
        end
        if (seg.t0 < 0 || !seg.link_en[l]) continue;
        frame(seg, l, records);
        align(seg, l, records);
      end
      if (seg.t0 < 0) return;
      wend = (seg.quiet_start + seg.quiet_len > seg.orbit_len) ? seg.orbit_len
          : seg.quiet_start + seg.quiet_len;
      for (int m = first_slot; m <= last_slot; m++) begin
        int rc;
        int x;
        bit delivered;
        bit open;
        expected_t e;
        err_cause_t cause;
        rc = c0 + 4 * m;
        if (rc >= seg.end_at) break;
        x = slot_crossing[m];
        open = (seg.quiet_len != 0) && (x >= seg.quiet_start) && (x < wend);
        delivered = 1'b0;
        e = '{default: 0};
        cause = '0;
        for (int l = 0; l < NumLinks; l++) begin
          if (!seg.link_en[l]) continue;
          if (slot_record[l].exists(m)) begin
            record_t r;
            r = slot_record[l][m];
            delivered = 1'b1;
            for (int b = 0; b < 4; b++) begin
              if (r.mask[b]) e.payload[(4*l+b)*LinkWidth+:LinkWidth] = r.data[b];
            end
            cause.framing |= r.flags[FlagFraming] || r.flags[FlagMissing];
            cause.misaligned |= r.flags[FlagMisaligned];
            cause.late |= r.flags[FlagLate];
            cause.resync |= r.flags[FlagResync];
            if (r.flags != 0) e.link_err |= 1 << l;
            if (r.end_cycle > e.last_beat3) e.last_beat3 = r.end_cycle;
          end else begin
            cause.missing = 1'b1;
            e.link_err |= 1 << l;
          end
        end
        if (open && !delivered) continue;
        // the model state is the one in force in the cycle before the read
        cause.model = !model_ok_at(seg, rc - 1);
        e.crossing = x;
        e.orbit_lsb = slot_orbit[m] % 16;
        e.cause = int'(cause);
        e.epoch = epoch_at(rc - 1);
        if (cause != 0) errored++;
        events[rc+1] = e;
      end
    endfunction
  endclass

endpackage
