module tb_sort;
  import nb_pkg::*;

  localparam int unsigned Latency = LatSort;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned MaxReported = 10;

  typedef struct {
    int unsigned due;
    int unsigned index;
    ranked_set_t ranked;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  object_set_t objects = '0;
  logic out_valid;
  ranked_set_t ranked;

  int unsigned cycle = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned sent = 0;
  expect_t expected[$];
  longint unsigned rng_state = 64'h9e37_79b9_7f4a_7c15;

  always #5 clk = ~clk;

  nb_sort u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .objects_i  (objects),
      .out_valid_o(out_valid),
      .ranked_o   (ranked)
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

  // reference: stable insertion sort by pT, highest first
  function automatic ranked_set_t reference_rank(object_set_t in_objects);
    int unsigned order  [NumObjects];
    ranked_set_t result;
    for (int i = 0; i < NumObjects; i++) begin
      int j = i;
      order[i] = i;
      while (j > 0 && in_objects[order[j-1]].pt < in_objects[order[j]].pt) begin
        int unsigned swap = order[j-1];
        order[j-1] = order[j];
        order[j]   = swap;
        j--;
      end
    end
    for (int r = 0; r < NumRanked; r++) begin
      result[r] = in_objects[order[r]];
    end
    return result;
  endfunction

  function automatic object_t random_object(logic [PtWidth-1:0] pt);
    logic [$bits(object_t)-1:0] bits = {rand32(), rand32()};
    object_t object = object_t'(bits);
    object.pt = pt;
    return object;
  endfunction

  function automatic logic [PtWidth-1:0] random_pt(int unsigned mode);
    case (mode)
      0: return PtWidth'(rand32());
      1: return PtWidth'(rand_below(4));
      2: return PtWidth'(rand_below(2)) ? 16'hffff : 16'h0000;
      default: return PtWidth'(16'h8000 + rand_below(8) - 4);
    endcase
  endfunction

  // driver
  function automatic void drive_now(logic valid, object_set_t in_objects);
    in_valid = valid;
    objects  = in_objects;
    if (valid && rst_n) begin
      expected.push_back('{due: cycle + Latency, index: sent, ranked: reference_rank(in_objects)
                         });
      sent++;
    end
  endfunction

  task automatic drive(logic valid, object_set_t in_objects);
    @(negedge clk);
    drive_now(valid, in_objects);
  endtask

  task automatic idle(int unsigned count);
    for (int i = 0; i < count; i++) begin
      drive(1'b0, object_set_t'({NumObjects * 2{rand32()}}));
    end
  endtask

  task automatic fail(string message);
    errors++;
    if (errors <= MaxReported) begin
      $display("%0t: mismatch: %s", $time, message);
    end
  endtask

  // scoreboard
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (expected.size() > 0 && expected[0].due == cycle) begin
        expect_t head;
        head = expected.pop_front();
        checks++;
        if (out_valid !== 1'b1) begin
          fail($sformatf("event %0d: out_valid low at its cycle", head.index));
        end
        for (int r = 0; r < NumRanked; r++) begin
          checks++;
          if (ranked[r] !== head.ranked[r]) begin
            fail(
                $sformatf(
                "event %0d rank %0d: expected %h, seen %h", head.index, r, head.ranked[r], ranked[r]
                ));
          end
        end
      end else begin
        checks++;
        if (out_valid !== 1'b0) begin
          fail($sformatf("out_valid high with no event due at cycle %0d", cycle));
        end
      end
    end
  end

  initial begin : watchdog
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  // tests
  task automatic test_all_equal();
    logic [PtWidth-1:0] values[6] = '{16'h0000, 16'h0001, 16'h7fff, 16'h8000, 16'hffff, 16'h1234};
    foreach (values[v]) begin
      object_set_t set;
      for (int i = 0; i < NumObjects; i++) set[i] = random_object(values[v]);
      drive(1'b1, set);
    end
    for (int n = 0; n < 200; n++) begin
      object_set_t set;
      logic [PtWidth-1:0] pt = PtWidth'(rand32());
      for (int i = 0; i < NumObjects; i++) set[i] = random_object(pt);
      drive(1'b1, set);
      idle(rand_below(2));
    end
  endtask

  // one pair equal and all others distinct, with the pair placed above, inside and below the
  // top 8, for every pair of input positions
  task automatic test_tie_pairs();
    for (int a = 0; a < NumObjects; a++) begin
      for (int b = a + 1; b < NumObjects; b++) begin
        for (int level = 0; level < 4; level++) begin
          object_set_t set;
          logic [PtWidth-1:0] tie_pt;
          for (int i = 0; i < NumObjects; i++) set[i] = random_object(PtWidth'(100 * (i + 1)));
          case (level)
            0: tie_pt = 16'hffff;
            1: tie_pt = PtWidth'(100 * 9 + 50);
            2: tie_pt = PtWidth'(100 * 8);
            default: tie_pt = 16'h0000;
          endcase
          set[a].pt = tie_pt;
          set[b].pt = tie_pt;
          drive(1'b1, set);
        end
      end
    end
  endtask

  // a run of equal values at every position of the input
  task automatic test_tie_runs();
    for (int start = 0; start < NumObjects; start++) begin
      for (int length = 2; start + length <= NumObjects; length++) begin
        object_set_t set;
        for (int i = 0; i < NumObjects; i++) set[i] = random_object(PtWidth'(rand_below(4000)));
        for (int i = start; i < start + length; i++) set[i].pt = 16'd2000;
        drive(1'b1, set);
      end
    end
  endtask

  task automatic test_random(int unsigned events, bit gaps);
    for (int n = 0; n < events; n++) begin
      object_set_t set;
      int unsigned mode = rand_below(4);
      for (int i = 0; i < NumObjects; i++) set[i] = random_object(random_pt(mode));
      drive(1'b1, set);
      if (gaps) idle(rand_below(4));
    end
  endtask

  task automatic test_reset_mid();
    test_random(50, 1'b0);
    // reset lands with events in every stage
    fork
      test_random(20, 1'b0);
      begin
        repeat (10) @(posedge clk);
        #2;
        rst_n = 1'b0;
        expected.delete();
      end
    join
    repeat (4) begin
      drive(1'b0, '0);
      checks++;
      if (out_valid !== 1'b0) fail("out_valid high in reset");
    end
    // the first cycle after reset carries an event
    @(negedge clk);
    rst_n = 1'b1;
    begin
      object_set_t set;
      for (int i = 0; i < NumObjects; i++) set[i] = random_object(random_pt(1));
      drive_now(1'b1, set);
    end
    test_random(200, 1'b1);
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    rng_state ^= 64'(test.len()) * 64'h1000_0001;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(2);
    case (test)
      "all_equal": test_all_equal();
      "tie_pairs": test_tie_pairs();
      "tie_runs": test_tie_runs();
      "random": test_random(20000, 1'b0);
      "random_gaps": test_random(5000, 1'b1);
      "random_xinit": test_random(5000, 1'b1);
      "reset_mid": test_reset_mid();
      default: begin
        $display("TEST FAILED: unknown test %s", test);
        $fatal(1, "unknown test");
      end
    endcase
    idle(Latency + 4);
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
