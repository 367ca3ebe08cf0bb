module tb_feat;
  import nb_pkg::*;
  import nb_model_pkg::*;

  localparam int unsigned WatchdogCycles = 1000000;
  localparam int unsigned MaxReported = 12;
  localparam int unsigned AddrHtThreshold = 'h028;
  localparam int unsigned AddrDr2Shift = 'h03C;
  localparam int unsigned AddrSine = 'h400;
  localparam int unsigned ModelTrees = 128;

  localparam feature_t CodeDphiMin = 16'h7800;
  localparam feature_t CodeDphiMax = 16'h87ff;
  localparam feature_t CodeMin = 16'h0000;
  localparam feature_t CodeMax = 16'hffff;

  // largest exact deltaR squared, 4095^2 + 2048^2
  localparam int unsigned Dr2SumMax = 20963329;
  localparam int unsigned NumShifts = 1 << Dr2ShiftWidth;

  typedef logic [PtWidth-1:0] pt_t;
  typedef logic [PhiWidth-1:0] phi_t;
  typedef logic [EtaWidth-1:0] eta_t;

  typedef struct {
    int unsigned  due;
    int unsigned  index;
    payload_t     payload;
    pt_t          threshold;
    int unsigned  shift;
    feature_vec_t features;
    tag_t         tag;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic event_valid = 1'b0;
  payload_t event_payload = '0;
  tag_t event_tag = '0;
  pt_t ht_threshold = '0;
  logic [Dr2ShiftWidth-1:0] dr2_shift = '0;
  logic sine_we = 1'b0;
  logic [SineIndexWidth-1:0] sine_addr = '0;
  logic [SineWidth-1:0] sine_wdata = '0;
  logic sine_read = 1'b0;
  logic [SineIndexWidth-1:0] sine_raddr = '0;

  logic twr_valid = 1'b0;
  payload_t twr_payload = '0;
  tag_t twr_tag = '0;

  logic [SineWidth-1:0] obj_sine_rdata;
  logic obj_fv_valid;
  feature_vec_t obj_fv;
  tag_t obj_fv_tag;
  logic [SineWidth-1:0] twr_sine_rdata;
  logic twr_fv_valid;
  feature_vec_t twr_fv;
  tag_t twr_fv_tag;

  int unsigned cycle = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned sent = 0;
  int unsigned reported_events = 0;
  expect_t expected[$];
  longint unsigned rng_state = 64'h2545_f491_4f6c_dd1d;
  logic [SineWidth-1:0] sine_shadow[SineEntries];

  // tower expectation for the inputs of this cycle
  logic twr_expect_valid = 1'b0;
  feature_vec_t twr_expect_fv = '0;
  tag_t twr_expect_tag = '0;

  // corner counters, taken from the expected features
  int unsigned seen_dphi_min[NumPairs];
  int unsigned seen_dphi_max[NumPairs];
  int unsigned seen_dr2_sat = 0;
  int unsigned seen_dr2_below = 0;
  int unsigned seen_ht_sat = 0;
  int unsigned seen_ht_max = 0;
  int unsigned seen_mht_min[2];
  int unsigned seen_mht_max[2];
  int unsigned seen_mht_inside[2];
  int unsigned seen_shift_sat[NumShifts];
  int unsigned seen_shift_below[NumShifts];
  int unsigned seen_shift_extreme[NumShifts];
  int unsigned seen_shift_dphi_min[NumShifts];

  always #5 clk = ~clk;

  nb_feat #(
      .Build(BuildObject)
  ) u_obj (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .event_valid_i   (event_valid),
      .event_payload_i (event_payload),
      .event_tag_i     (event_tag),
      .ht_threshold_i(ht_threshold),
      .dr2_shift_i   (dr2_shift),
      .sine_we_i     (sine_we),
      .sine_addr_i   (sine_addr),
      .sine_wdata_i  (sine_wdata),
      .sine_read_i   (sine_read),
      .sine_raddr_i  (sine_raddr),
      .sine_rdata_o  (obj_sine_rdata),
      .features_valid_o    (obj_fv_valid),
      .features_o          (obj_fv),
      .features_tag_o      (obj_fv_tag)
  );

  // the tower build has no object feature registers, so its ports are tied off as in the core
  nb_feat #(
      .Build(BuildTower)
  ) u_twr (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .event_valid_i   (twr_valid),
      .event_payload_i (twr_payload),
      .event_tag_i     (twr_tag),
      .ht_threshold_i('0),
      .dr2_shift_i   ('0),
      .sine_we_i     (1'b0),
      .sine_addr_i   ('0),
      .sine_wdata_i  ('0),
      .sine_read_i   (1'b0),
      .sine_raddr_i  ('0),
      .sine_rdata_o  (twr_sine_rdata),
      .features_valid_o    (twr_fv_valid),
      .features_o          (twr_fv),
      .features_tag_o      (twr_fv_tag)
  );

  // xorshift64, fixed seeds
  function automatic logic [31:0] rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return rand32() % limit;
  endfunction

  function automatic logic [SineWidth-1:0] standard_sine(int unsigned index);
    real angle = 2.0 * 3.14159265358979323846 * real'(4 * index + 2) / 4096.0;
    return SineWidth'(longint'($floor(65535.0 * $sin(angle) + 0.5)));
  endfunction

  // stimulus helpers
  function automatic object_t make_object(pt_t pt, eta_t eta, phi_t phi);
    object_t object;
    object.pt      = pt;
    object.eta     = eta;
    object.phi     = phi;
    object.kind    = TypeWidth'(rand32());
    object.quality = QualityWidth'(rand32());
    return object;
  endfunction

  function automatic object_t random_object(pt_t pt);
    return make_object(pt, eta_t'(rand32()), phi_t'(rand32()));
  endfunction

  // the reserved bits above each object are random and must be ignored
  function automatic payload_t pack_payload(object_set_t set);
    payload_t payload;
    for (int i = 0; i < NumObjects; i++) begin
      payload[ObjectSlot*i+:ObjectSlot] = {16'(rand32()), set[i]};
    end
    return payload;
  endfunction

  function automatic pt_t random_pt(int unsigned mode, pt_t threshold);
    case (mode)
      0: return pt_t'(rand32());
      1: return pt_t'(rand_below(256));
      2: return pt_t'(int'(threshold) + rand_below(3) - 1);
      3: return rand_below(2) ? 16'hffff : pt_t'(rand_below(8));
      default: return pt_t'(rand_below(8) * 1000);
    endcase
  endfunction

  function automatic object_set_t random_set();
    object_set_t set;
    int unsigned mode = rand_below(5);
    for (int i = 0; i < NumObjects; i++) begin
      set[i] = random_object(random_pt(rand_below(4) == 0 ? rand_below(5) : mode, ht_threshold));
    end
    return set;
  endfunction

  function automatic tag_t random_tag();
    logic [$bits(tag_t)-1:0] bits = {rand32(), rand32()};
    return tag_t'(bits);
  endfunction

  // driver, every call starts one cycle at the falling edge
  task automatic next_cycle();
    @(negedge clk);
    event_valid  = 1'b0;
    sine_we    = 1'b0;
    twr_valid  = 1'b0;
    twr_expect_valid = 1'b0;
    sine_raddr = SineIndexWidth'(rand32());
    // a read in every eighth cycle, noise on the address in between
    sine_read  = (cycle % 8) == 0;
  endtask

  task automatic idle(int unsigned count);
    repeat (count) next_cycle();
  endtask

  function automatic void set_threshold(pt_t value);
    ht_threshold = value;
    nbm_reg_write(AddrHtThreshold, int'(value));
  endfunction

  function automatic void set_shift(int unsigned value);
    dr2_shift = Dr2ShiftWidth'(value);
    nbm_reg_write(AddrDr2Shift, int'(value));
  endfunction

  function automatic void write_sine(int unsigned index, logic [SineWidth-1:0] value);
    sine_we    = 1'b1;
    sine_addr  = SineIndexWidth'(index);
    sine_wdata = value;
    nbm_reg_write(int'(AddrSine + 4 * index), int'(value));
  endfunction

  function automatic void count_corners(feature_vec_t features);
    for (int k = 0; k < NumPairs; k++) begin
      if (features[FeatDphiBase+k] == CodeDphiMin) seen_dphi_min[k]++;
      if (features[FeatDphiBase+k] == CodeDphiMax) seen_dphi_max[k]++;
      if (features[FeatDr2Base+k] == CodeMax) seen_dr2_sat++;
      if (features[FeatDr2Base+k] inside {[16'hfff0 : 16'hfffe]}) seen_dr2_below++;
    end
    for (int k = 0; k < NumPairs; k++) begin
      if (features[FeatDr2Base+k] == CodeMax) seen_shift_sat[dr2_shift]++;
      if (features[FeatDr2Base+k] inside {[16'hff00 : 16'hfffe]}) seen_shift_below[dr2_shift]++;
      if (features[FeatDr2Base+k] == feature_t'((Dr2SumMax >> dr2_shift) > 65535 ? 65535
          : (Dr2SumMax >> dr2_shift))) begin
        seen_shift_extreme[dr2_shift]++;
      end
      if (features[FeatDphiBase+k] == CodeDphiMin) seen_shift_dphi_min[dr2_shift]++;
    end
    if (features[FeatHt] == CodeMax) seen_ht_sat++;
    for (int axis = 0; axis < 2; axis++) begin
      feature_t code = features[FeatMhtX+axis];
      if (code == CodeMin) seen_mht_min[axis]++;
      if (code == CodeMax) seen_mht_max[axis]++;
      if (code inside {16'h0001, 16'h0002, 16'hfffe, 16'hfffd}) seen_mht_inside[axis]++;
    end
  endfunction

  function automatic void send_event(payload_t payload);
    expect_t entry;
    bit [1023:0] features;
    nbm_features(payload, features);
    event_valid       = 1'b1;
    event_payload     = payload;
    event_tag         = random_tag();
    entry.due       = cycle + LatFeatObj;
    entry.index     = sent;
    entry.payload   = payload;
    entry.threshold = ht_threshold;
    entry.shift     = dr2_shift;
    entry.features  = feature_vec_t'(features);
    entry.tag       = event_tag;
    count_corners(entry.features);
    expected.push_back(entry);
    sent++;
  endfunction

  function automatic void send_tower(payload_t payload);
    bit [1023:0] features;
    nbm_features(payload, features);
    twr_valid        = 1'b1;
    twr_payload      = payload;
    twr_tag          = random_tag();
    twr_expect_valid = 1'b1;
    twr_expect_fv    = feature_vec_t'(features);
    twr_expect_tag   = twr_tag;
    sent++;
  endfunction

  task automatic event_slot(payload_t payload);
    next_cycle();
    send_event(payload);
    idle(SlotCycles - 1);
  endtask

  task automatic fail(string message);
    errors++;
    if (errors <= MaxReported) $display("%0t: mismatch: %s", $time, message);
  endtask

  function automatic void report_event(expect_t head);
    if (reported_events < 3) begin
      reported_events++;
      $display("  event %0d stimulus: threshold %0d shift %0d payload %h", head.index,
               head.threshold, head.shift, head.payload);
    end
  endfunction

  // scoreboard, object build
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (expected.size() > 0 && expected[0].due == cycle) begin
        expect_t head;
        bit bad;
        bad  = 1'b0;
        head = expected.pop_front();
        checks++;
        if (obj_fv_valid !== 1'b1) begin
          fail($sformatf("event %0d: features_valid low at its cycle", head.index));
          bad = 1'b1;
        end
        checks++;
        if (obj_fv_tag !== head.tag) begin
          fail($sformatf("event %0d: tag expected %h, seen %h", head.index, head.tag, obj_fv_tag));
          bad = 1'b1;
        end
        for (int j = 0; j < NumFeatures; j++) begin
          checks++;
          if (obj_fv[j] !== head.features[j]) begin
            fail($sformatf(
                 "event %0d feature %0d: expected %h, seen %h",
                 head.index,
                 j,
                 head.features[j],
                 obj_fv[j]
                 ));
            bad = 1'b1;
          end
          // unused indices read 0 whatever the model says
          if (j >= ObjFeatures) begin
            checks++;
            if (obj_fv[j] !== '0) begin
              fail($sformatf("event %0d feature %0d not 0", head.index, j));
              bad = 1'b1;
            end
          end
        end
        if (bad) report_event(head);
      end else begin
        checks++;
        if (obj_fv_valid !== 1'b0)
          fail($sformatf("features_valid high with no event due, cycle %0d", cycle));
      end
    end
  end

  // scoreboard, tower build, same cycle as the input
  always @(posedge clk) begin
    if (rst_n) begin
      checks++;
      if (twr_fv_valid !== twr_expect_valid) fail("tower features_valid differs from its input");
      if (twr_expect_valid) begin
        checks++;
        if (twr_fv !== twr_expect_fv || twr_fv_tag !== twr_expect_tag) begin
          fail($sformatf("tower event: expected %h, seen %h", twr_expect_fv, twr_fv));
        end
      end
    end
  end

  // register readback against the written values, 0 after reset, taken one cycle after a read
  // with a write of the read cycle already applied, and held until the next read
  logic [SineIndexWidth-1:0] sine_raddr_q = '0;
  logic [SineWidth-1:0] sine_answer_q = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (sine_shadow[i]) sine_shadow[i] <= '0;
      sine_answer_q <= '0;
    end else begin
      checks++;
      if (obj_sine_rdata !== sine_answer_q) begin
        fail($sformatf(
             "SINE[%0d] reads %h, expected %h", sine_raddr_q, obj_sine_rdata, sine_answer_q));
      end
      if (sine_read) begin
        sine_raddr_q <= sine_raddr;
        sine_answer_q <= (sine_we && sine_addr == sine_raddr) ? sine_wdata
            : sine_shadow[sine_raddr];
      end
      checks++;
      if (twr_sine_rdata !== '0)
        fail($sformatf("tower sine read port %h, expected 0", twr_sine_rdata));
      if (sine_we) sine_shadow[sine_addr] <= sine_wdata;
    end
  end

  initial begin : watchdog
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  // table loads, one write per cycle
  task automatic load_standard_table();
    for (int i = 0; i < SineEntries; i++) begin
      next_cycle();
      write_sine(i, standard_sine(i));
    end
    idle(1);
  endtask

  task automatic load_random_table();
    for (int i = 0; i < SineEntries; i++) begin
      next_cycle();
      write_sine(i, SineWidth'(rand32()));
    end
    idle(1);
  endtask

  // random events at full rate, the threshold changed in a gap slot
  task automatic run_random(int unsigned events);
    for (int n = 0; n < events; n++) begin
      if (n % 250 == 0) begin
        idle(1);
        next_cycle();
        case (rand_below(
            3
        ))
          0: set_threshold('0);
          1: set_threshold(pt_t'(rand_below(2000)));
          default: set_threshold(pt_t'(rand32()));
        endcase
      end
      event_slot(pack_payload(random_set()));
    end
  endtask

  // top four ranks placed at random input positions, the rest below them
  function automatic object_set_t top_four(eta_t eta[4], phi_t phi[4]);
    object_set_t set;
    int unsigned position[4];
    for (int i = 0; i < NumObjects; i++) set[i] = random_object(pt_t'(rand_below(900)));
    for (int r = 0; r < 4; r++) begin
      bit taken;
      do begin
        position[r] = rand_below(NumObjects);
        taken = 1'b0;
        for (int q = 0; q < r; q++) if (position[q] == position[r]) taken = 1'b1;
      end while (taken);
      set[position[r]] = make_object(pt_t'(60000 - 10000 * r), eta[r], phi[r]);
    end
    return set;
  endfunction

  task automatic test_dphi_edges();
    phi_t values[9] = '{0, 1, 1023, 1024, 2047, 2048, 2049, 3072, 4095};
    load_standard_table();
    for (int a = 0; a < 9; a++) begin
      for (int b = 0; b < 9; b++) begin
        for (int c = 0; c < 9; c++) begin
          for (int d = 0; d < 9; d++) begin
            eta_t eta[4];
            phi_t phi[4];
            foreach (eta[r]) eta[r] = eta_t'(rand32());
            phi = '{values[a], values[b], values[c], values[d]};
            event_slot(pack_payload(top_four(eta, phi)));
          end
        end
      end
    end
  endtask

  task automatic test_dr2_sat();
    int etas[10] = '{-2048, -213, -142, -1, 0, 1, 142, 213, 255, 2047};
    int phis[11] = '{0, 1, 22, 142, 213, 256, 2048, 4095, 3883, 3954, 3840};
    load_standard_table();
    for (int n = 0; n < 8000; n++) begin
      eta_t eta[4];
      phi_t phi[4];
      foreach (eta[r]) begin
        eta[r] = eta_t'(etas[rand_below(10)]);
        phi[r] = phi_t'(phis[rand_below(11)]);
      end
      event_slot(pack_payload(top_four(eta, phi)));
    end
    // 142^2 + 213^2 = 65533, 256^2 = 65536, 256^2 + 1 = 65537, 255^2 = 65025
    begin
      eta_t eta[4];
      phi_t phi[4];
      eta = '{eta_t'(0), eta_t'(142), eta_t'(256), eta_t'(255)};
      phi = '{phi_t'(0), phi_t'(213), phi_t'(1), phi_t'(0)};
      event_slot(pack_payload(top_four(eta, phi)));
      eta = '{eta_t'(2047), eta_t'(-2048), eta_t'(0), eta_t'(-256)};
      phi = '{phi_t'(0), phi_t'(2048), phi_t'(0), phi_t'(0)};
      event_slot(pack_payload(top_four(eta, phi)));
    end
  endtask

  // the shift is changed only once the pipeline holds no event
  task automatic change_shift(int unsigned value);
    idle(LatFeatObj + 1);
    next_cycle();
    set_shift(value);
  endtask

  // ranks i and j of one pair get the given separation, the other two ranks random
  task automatic send_separation(int unsigned pair, int deta, int dphi);
    int first[NumPairs] = '{0, 0, 0, 1, 1, 2};
    int second[NumPairs] = '{1, 2, 3, 2, 3, 3};
    eta_t eta[4];
    phi_t phi[4];
    foreach (eta[r]) begin
      eta[r] = eta_t'(rand32());
      phi[r] = phi_t'(rand32());
    end
    // deta = eta_i - eta_j within -2048 to 2047 on both sides
    if (deta >= 0) begin
      eta[first[pair]]  = eta_t'(deta - 2048);
      eta[second[pair]] = eta_t'(-2048);
    end else begin
      eta[first[pair]]  = eta_t'(-2048);
      eta[second[pair]] = eta_t'(-2048 - deta);
    end
    phi[second[pair]] = phi_t'(rand32());
    phi[first[pair]]  = phi[second[pair]] + phi_t'(dphi);
    event_slot(pack_payload(top_four(eta, phi)));
  endtask

  // separations whose exact sums lie closest below and at or above a bound
  task automatic find_around(longint bound, output int below_eta, output int below_phi,
                             output int above_eta, output int above_phi, output bit found_above);
    longint best_below = -1;
    longint best_above = 64'h7fff_ffff_ffff;
    below_eta = 0;
    below_phi = 0;
    above_eta = 0;
    above_phi = 0;
    for (int deta = 0; deta <= 4095; deta++) begin
      longint rest = bound - 1 - longint'(deta) * deta;
      int dphi;
      if (rest < 0) begin
        dphi = -1;
      end else begin
        dphi = int'($floor($sqrt(real'(rest))));
        while (longint'(dphi) * dphi > rest) dphi--;
        while (longint'(dphi + 1) * (dphi + 1) <= rest) dphi++;
        if (dphi > 2048) dphi = 2048;
      end
      if (dphi >= 0) begin
        longint sum = longint'(deta) * deta + longint'(dphi) * dphi;
        if (sum > best_below) begin
          best_below = sum;
          below_eta  = deta;
          below_phi  = dphi;
        end
      end
      if (dphi + 1 <= 2048) begin
        longint sum = longint'(deta) * deta + longint'(dphi + 1) * (dphi + 1);
        if (sum < best_above) begin
          best_above = sum;
          above_eta  = deta;
          above_phi  = dphi + 1;
        end
      end
    end
    found_above = best_above >= bound && best_above <= Dr2SumMax;
  endtask

  task automatic test_dr2_shift();
    int unsigned shifts[$] = '{0, 15, 6, 8, 9, 1, 7, 14};
    int etas[10] = '{-2048, -213, -142, -1, 0, 1, 142, 213, 255, 2047};
    int phis[11] = '{0, 1, 22, 142, 213, 256, 2048, 4095, 3883, 3954, 3840};
    load_standard_table();
    for (int extra = 0; extra < NumShifts; extra++) shifts.push_back(extra);
    foreach (shifts[n]) begin
      int unsigned shift = shifts[n];
      change_shift(shift);
      // on each side of the saturation bound and of the largest unsaturated code
      for (int top = 65535; top <= 65536; top++) begin
        int below_eta, below_phi, above_eta, above_phi;
        bit found_above;
        find_around(longint'(top) << shift, below_eta, below_phi, above_eta, above_phi,
                    found_above);
        for (int pair = 0; pair < NumPairs; pair++) begin
          int sign = (pair % 2 == 0) ? 1 : -1;
          send_separation(pair, sign * below_eta, below_phi);
          send_separation(pair, -sign * below_eta, -below_phi);
          if (found_above) begin
            send_separation(pair, sign * above_eta, above_phi);
            send_separation(pair, -sign * above_eta, -above_phi);
          end
        end
      end
      for (int pair = 0; pair < NumPairs; pair++) begin
        // delta-phi of -2048 alone and at the largest delta-eta
        send_separation(pair, 0, 2048);
        send_separation(pair, 4095, 2048);
        send_separation(pair, -4095, 2048);
        send_separation(pair, 4095, 0);
        send_separation(pair, 0, 0);
        send_separation(pair, 1, -1);
      end
      for (int k = 0; k < 150; k++) begin
        eta_t eta[4];
        phi_t phi[4];
        foreach (eta[r]) begin
          eta[r] = eta_t'(etas[rand_below(10)]);
          phi[r] = phi_t'(phis[rand_below(11)]);
        end
        event_slot(pack_payload(top_four(eta, phi)));
        event_slot(pack_payload(random_set()));
      end
    end
    change_shift(0);
    run_random(200);
  endtask

  task automatic test_ht_sat();
    load_standard_table();
    next_cycle();
    set_threshold('0);
    for (int n = 0; n < 600; n++) begin
      object_set_t set;
      case (n % 6)
        0: for (int i = 0; i < NumObjects; i++) set[i] = random_object(16'hffff);
        1: begin
          for (int i = 0; i < NumObjects; i++) set[i] = random_object('0);
          set[rand_below(NumObjects)].pt = 16'hffff;
        end
        2: begin
          int unsigned first = rand_below(8);
          for (int i = 0; i < NumObjects; i++) set[i] = random_object('0);
          set[first].pt = 16'hffff;
          set[8+rand_below(8)].pt = 16'h0001;
        end
        3: begin
          // sixteen values that sum to 65535 or 65536
          int unsigned total = 65535 + (n / 6) % 2;
          for (int i = 0; i < NumObjects - 1; i++) begin
            set[i] = random_object(pt_t'(rand_below(4096)));
            total -= set[i].pt;
          end
          set[NumObjects-1] = random_object(pt_t'(total));
        end
        4: for (int i = 0; i < NumObjects; i++) set[i] = random_object(pt_t'(4096 + rand_below(8)));
        default: for (int i = 0; i < NumObjects; i++) set[i] = random_object(pt_t'(rand32()));
      endcase
      event_slot(pack_payload(set));
    end
  endtask

  task automatic test_ht_threshold();
    pt_t thresholds[7] = '{16'd0, 16'd1, 16'd1000, 16'd32767, 16'd32768, 16'd65534, 16'd65535};
    load_random_table();
    foreach (thresholds[t]) begin
      idle(1);
      next_cycle();
      set_threshold(thresholds[t]);
      for (int n = 0; n < 300; n++) begin
        object_set_t set;
        for (int i = 0; i < NumObjects; i++) begin
          set[i] = random_object(pt_t'(int'(thresholds[t]) + rand_below(3) - 1));
        end
        if (n % 10 == 0) for (int i = 0; i < NumObjects; i++) set[i].pt = thresholds[t];
        if (n % 10 == 1 && thresholds[t] != 16'hffff) begin
          for (int i = 0; i < NumObjects; i++) set[i].pt = thresholds[t] + 1'b1;
        end
        event_slot(pack_payload(set));
      end
    end
  endtask

  task automatic run_quadrants();
    phi_t boundaries[8] = '{0, 1023, 1024, 2047, 2048, 3071, 3072, 4095};
    // one object alone at each boundary, in every input position
    foreach (boundaries[b]) begin
      for (int position = 0; position < NumObjects; position++) begin
        object_set_t set;
        for (int i = 0; i < NumObjects; i++) set[i] = random_object('0);
        set[position] = make_object(pt_t'(1 + rand32() % 65535), eta_t'(rand32()), boundaries[b]);
        event_slot(pack_payload(set));
      end
    end
    // all objects on boundaries
    for (int n = 0; n < 500; n++) begin
      object_set_t set;
      for (int i = 0; i < NumObjects; i++) begin
        set[i] = make_object(pt_t'(rand32()), eta_t'(rand32()), boundaries[rand_below(8)]);
      end
      event_slot(pack_payload(set));
    end
  endtask

  task automatic test_mht_quadrants();
    next_cycle();
    set_threshold('0);
    load_standard_table();
    run_quadrants();
    load_random_table();
    run_quadrants();
  endtask

  // sums placed on each side of -32768 and 32767, along x and along y
  task automatic test_mht_sat();
    phi_t axes[4] = '{0, 1024, 2048, 3072};
    next_cycle();
    set_threshold('0);
    load_standard_table();
    foreach (axes[a]) begin
      for (int target = 32764; target <= 32772; target++) begin
        for (int split = 1; split <= 4; split++) begin
          object_set_t set;
          int unsigned left = target;
          for (int i = 0; i < NumObjects; i++) set[i] = random_object('0);
          // with S[255] = 65535 an object of pT p adds p - 1 along its axis
          for (int k = 0; k < split; k++) begin
            int unsigned share = (k == split - 1) ? left : target / split;
            set[k*3] = make_object(pt_t'(share + 1), eta_t'(rand32()), axes[a]);
            left -= share;
          end
          event_slot(pack_payload(set));
        end
      end
      for (int n = 0; n < 20; n++) begin
        object_set_t set;
        for (int i = 0; i < NumObjects; i++) begin
          set[i] = make_object(16'hffff - pt_t'(rand_below(16)), eta_t'(rand32()), axes[a]);
        end
        event_slot(pack_payload(set));
      end
    end
    for (int n = 0; n < 400; n++) begin
      object_set_t set;
      phi_t phi = phi_t'(rand32());
      for (int i = 0; i < NumObjects; i++) begin
        set[i] = make_object(pt_t'(rand32()), eta_t'(rand32()), phi + phi_t'(rand_below(64)));
      end
      event_slot(pack_payload(set));
    end
  endtask

  // table entries and threshold rewritten just before each event
  task automatic test_sine_update();
    load_random_table();
    for (int n = 0; n < 1500; n++) begin
      object_set_t set = random_set();
      int unsigned writes = 1 + rand_below(4);
      // the previous event read its last group in the cycle before these writes
      for (int w = 0; w < writes; w++) begin
        int unsigned object = rand_below(NumObjects);
        logic [SineIndexWidth-1:0] index = set[object].phi[PhiWidth-3-:SineIndexWidth];
        next_cycle();
        if (rand_below(2) != 0) index = ~index;
        write_sine(index, SineWidth'(rand32()));
        if (w == writes - 1 && rand_below(2) != 0) set_threshold(pt_t'(rand_below(40000)));
      end
      event_slot(pack_payload(set));
    end
  endtask

  task automatic test_sine_readback();
    // reset values first, then every entry written and read back
    for (int i = 0; i < SineEntries; i++) begin
      next_cycle();
      sine_read  = 1'b1;
      sine_raddr = SineIndexWidth'(i);
    end
    load_random_table();
    for (int i = 0; i < 2000; i++) begin
      next_cycle();
      if (rand_below(2) != 0) write_sine(rand_below(SineEntries), SineWidth'(rand32()));
      sine_read  = 1'b1;
      sine_raddr = rand_below(2) != 0 ? sine_addr : SineIndexWidth'(rand32());
    end
    run_random(200);
  endtask

  // An answer is held through idle stretches with writes and address noise, then the first read
  // after the stretch is checked, and reads of an entry just written, in the next cycle and in
  // the cycle of the write.
  task automatic test_sine_hold();
    load_random_table();
    for (int n = 0; n < 300; n++) begin
      int unsigned index = rand_below(SineEntries);
      int unsigned gap = 1 + rand_below(200);
      next_cycle();
      sine_read  = 1'b1;
      sine_raddr = SineIndexWidth'(index);
      for (int i = 0; i < gap; i++) begin
        next_cycle();
        sine_read = 1'b0;
        if (rand_below(4) == 0) write_sine(rand_below(SineEntries), SineWidth'(rand32()));
      end
      next_cycle();
      sine_read  = 1'b1;
      sine_raddr = rand_below(2) != 0 ? SineIndexWidth'(index) : SineIndexWidth'(rand32());
      next_cycle();
      sine_read = 1'b0;
      write_sine(index, SineWidth'(rand32()));
      next_cycle();
      sine_read  = 1'b1;
      sine_raddr = SineIndexWidth'(index);
      next_cycle();
      write_sine(index, SineWidth'(rand32()));
      sine_read  = 1'b1;
      sine_raddr = SineIndexWidth'(index);
    end
    run_random(100);
  endtask

  task automatic test_reset_mid();
    load_random_table();
    run_random(100);
    fork
      run_random(20);
      begin
        repeat (22) @(posedge clk);
        #2;
        rst_n = 1'b0;
        expected.delete();
      end
    join
    repeat (4) begin
      next_cycle();
      checks++;
      if (obj_fv_valid !== 1'b0) fail("features_valid high in reset");
    end
    expected.delete();
    // registers return to their reset values, the table reads 0
    nbm_init(0, ModelTrees);
    ht_threshold = '0;
    @(negedge clk);
    rst_n = 1'b1;
    event_valid = 1'b0;
    sine_we = 1'b0;
    // an event and a table write in the first cycle after reset, the write to an entry that the
    // event does not read
    begin
      object_set_t set = random_set();
      bit used[SineEntries];
      int unsigned free_index = rand_below(SineEntries);
      for (int i = 0; i < NumObjects; i++) begin
        used[set[i].phi[PhiWidth-3-:SineIndexWidth]]  = 1'b1;
        used[~set[i].phi[PhiWidth-3-:SineIndexWidth]] = 1'b1;
      end
      while (used[free_index]) free_index = (free_index + 1) % SineEntries;
      send_event(pack_payload(set));
      write_sine(free_index, SineWidth'(rand32()));
      sine_read  = 1'b1;
      sine_raddr = SineIndexWidth'(free_index);
    end
    next_cycle();
    sine_read  = 1'b1;
    sine_raddr = sine_addr;
    idle(SlotCycles - 2);
    run_random(100);
    load_standard_table();
    run_random(200);
  endtask

  task automatic test_tower();
    nbm_init(1, ModelTrees);
    for (int n = 0; n < 4000; n++) begin
      payload_t payload;
      for (int w = 0; w < PayloadWidth / 32; w++) payload[32*w+:32] = rand32();
      next_cycle();
      send_tower(payload);
      if (n >= 2000) idle(SlotCycles - 1);
    end
  endtask

  task automatic require(string name, int unsigned count);
    checks++;
    if (count == 0) fail($sformatf("corner not reached: %s", name));
  endtask

  initial begin
    string test;
    foreach (seen_dphi_min[k]) begin
      seen_dphi_min[k] = 0;
      seen_dphi_max[k] = 0;
    end
    foreach (seen_shift_sat[k]) begin
      seen_shift_sat[k] = 0;
      seen_shift_below[k] = 0;
      seen_shift_extreme[k] = 0;
      seen_shift_dphi_min[k] = 0;
    end
    foreach (seen_mht_min[a]) begin
      seen_mht_min[a] = 0;
      seen_mht_max[a] = 0;
      seen_mht_inside[a] = 0;
    end
    if (!$value$plusargs("test=%s", test)) test = "random_std";
    for (int i = 0; i < test.len(); i++) rng_state = rng_state * 31 + 64'(test[i]);
    nbm_init(0, ModelTrees);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(2);
    case (test)
      "random_std", "random_xinit": begin
        load_standard_table();
        run_random(5000);
      end
      "random_table": begin
        load_random_table();
        run_random(5000);
      end
      "dphi_edges": begin
        test_dphi_edges();
        for (int k = 0; k < NumPairs; k++) begin
          require($sformatf("dphi -2048 pair %0d", k), seen_dphi_min[k]);
          require($sformatf("dphi 2047 pair %0d", k), seen_dphi_max[k]);
        end
      end
      "dr2_sat": begin
        test_dr2_sat();
        require("dr2 saturated", seen_dr2_sat);
        require("dr2 just below saturation", seen_dr2_below);
      end
      "dr2_shift": begin
        test_dr2_shift();
        for (int shift = 0; shift < NumShifts; shift++) begin
          require($sformatf("shift %0d: largest sum", shift), seen_shift_extreme[shift]);
          require($sformatf("shift %0d: dphi -2048", shift), seen_shift_dphi_min[shift]);
          // the largest sum reaches 65535 << shift only up to shift 8
          if (shift <= 8) begin
            require($sformatf("shift %0d: code just below 65535", shift), seen_shift_below[shift]);
            require($sformatf("shift %0d: saturated", shift), seen_shift_sat[shift]);
          end
        end
      end
      "ht_sat": begin
        test_ht_sat();
        require("ht saturated", seen_ht_sat);
      end
      "ht_threshold": test_ht_threshold();
      "mht_quadrants": test_mht_quadrants();
      "mht_sat": begin
        test_mht_sat();
        for (int a = 0; a < 2; a++) begin
          require($sformatf("mht axis %0d at -32768", a), seen_mht_min[a]);
          require($sformatf("mht axis %0d at 32767", a), seen_mht_max[a]);
          require($sformatf("mht axis %0d next to the limits", a), seen_mht_inside[a]);
        end
      end
      "sine_update": test_sine_update();
      "sine_readback": test_sine_readback();
      "sine_hold": test_sine_hold();
      "reset_mid": test_reset_mid();
      "tower": test_tower();
      default: begin
        $display("TEST FAILED: unknown test %s", test);
        $fatal(1, "unknown test");
      end
    endcase
    idle(LatFeatObj + 4);
    if (expected.size() != 0) fail($sformatf("%0d events never came out", expected.size()));
    $display("test %s: %0d events, %0d checks, %0d errors", test, sent, checks, errors);
    if (errors != 0 || sent == 0 || checks == 0) begin
      $display("TEST FAILED");
      $fatal(1, "test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
