module tb_mdl
  import nb_pkg::*;
#(
    parameter int unsigned NumTrees = 128
);

  localparam int unsigned InFlightCycles = 20;
  localparam int unsigned TreeRows = 2 * NumTrees;
  localparam int unsigned RowCount = TreeRows + TailRows;
  localparam int unsigned Words = WordsPerRow;
  // cycles from the start decision to the first row on the bus: shadow read, bus register
  localparam int unsigned CopyLatency = 2;
  localparam int unsigned WatchdogCycles = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic shd_req = 1'b0;
  logic shd_write = 1'b0;
  row_addr_t shd_row = '0;
  logic [3:0] shd_word = '0;
  logic [31:0] shd_wdata = '0;
  logic shd_ack;
  logic shd_err;
  logic [31:0] shd_rdata;
  logic commit_req = 1'b0;
  logic window_open = 1'b0;
  logic [WindowLeftWidth-1:0] window_left = '0;
  logic restart_scheduled = 1'b0;
  logic evt_read = 1'b0;
  logic playback = 1'b0;
  model_wr_t model_wr;
  epoch_t epoch;
  logic model_valid;
  logic copying;
  logic pending;
  logic done;
  logic abort;
  logic [15:0] abort_count;

  nb_mdl #(
      .NumTrees      (NumTrees),
      .InFlightCycles(InFlightCycles)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .shd_req_i          (shd_req),
      .shd_write_i        (shd_write),
      .shd_row_i          (shd_row),
      .shd_word_i         (shd_word),
      .shd_wdata_i        (shd_wdata),
      .shd_ack_o          (shd_ack),
      .shd_err_o          (shd_err),
      .shd_rdata_o        (shd_rdata),
      .commit_req_i       (commit_req),
      .window_open_i      (window_open),
      .window_left_i      (window_left),
      .restart_scheduled_i(restart_scheduled),
      .evt_read_i         (evt_read),
      .playback_active_i  (playback),
      .model_wr_o         (model_wr),
      .epoch_o            (epoch),
      .model_valid_o      (model_valid),
      .copying_o          (copying),
      .pending_o          (pending),
      .done_o             (done),
      .abort_o            (abort),
      .abort_count_o      (abort_count)
  );

  always #1 clk = ~clk;

  // checking
  int unsigned checks = 0;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("TEST FAILED at cycle %0d: %s", cycle, what);
      $fatal(1, "mismatch");
    end
  endtask

  // reference model, written from the commit rules
  logic [31:0] mirror[RowCount][Words];
  bit m_pending, m_started;
  longint m_start_cycle;
  longint m_last_read;
  bit m_open_pending;
  bit m_last_open;
  bit m_abort_next;
  int unsigned m_epoch;
  bit m_valid;
  int unsigned m_aborts;
  bit m_done_now;
  bit m_read_due;
  bit m_read_err;
  logic [31:0] m_read_data;
  int unsigned rows_seen;
  longint first_row_cycle;
  longint last_row_cycle;
  longint done_cycle;
  longint start_cycle;
  int unsigned dones;
  int unsigned aborts_seen;

  function automatic int unsigned seq_row(int unsigned i);
    return (i < TreeRows) ? i : RowBias + i - TreeRows;
  endfunction

  function automatic int row_slot(int unsigned row);
    if (row < TreeRows) return row;
    if (row >= RowBias && row <= RowLast) return TreeRows + row - RowBias;
    return -1;
  endfunction

  function automatic bit copy_running();
    return m_started && (cycle >= m_start_cycle + 1) && (cycle <= m_start_cycle + RowCount + 1);
  endfunction

  task automatic model_reset();
    m_pending = 0;
    m_started = 0;
    m_last_read = -1000;
    m_open_pending = 0;
    m_last_open = 0;
    m_abort_next = 0;
    m_epoch = 0;
    m_valid = 0;
    m_aborts = 0;
    m_done_now = 0;
    m_read_due = 0;
  endtask

  initial model_reset();

  always @(posedge clk) begin
    bit start;
    bit in_flight_ok;
    bit exp_valid;
    int unsigned exp_row;
    int slot;
    cycle++;
    if (!rst_n) begin
      model_reset();
      check(
          !pending && !copying && !model_wr.valid && !done && !abort && !model_valid
            && epoch == 0 && abort_count == 0,
          "outputs in reset");
    end else begin
      // outputs of this cycle
      exp_valid = m_started && (cycle >= m_start_cycle + CopyLatency)
          && (cycle < m_start_cycle + CopyLatency + RowCount);
      check(model_wr.valid == exp_valid, $sformatf(
            "bus valid %0b, expected %0b", model_wr.valid, exp_valid));
      if (exp_valid) begin
        exp_row = seq_row(int'(cycle - m_start_cycle - CopyLatency));
        check(model_wr.row == row_addr_t'(exp_row), $sformatf(
              "bus row %0d, expected %0d", model_wr.row, exp_row));
        for (int w = 0; w < Words; w++) begin
          check(model_wr.data[32*w+:32] == mirror[row_slot(exp_row)][w], $sformatf(
                "bus row %0d word %0d", exp_row, w));
        end
        if (rows_seen == 0) first_row_cycle = cycle;
        last_row_cycle = cycle;
        rows_seen++;
      end
      m_done_now = m_started && (cycle == m_start_cycle + CopyLatency + RowCount);
      if (m_done_now) begin
        m_started = 0;
        m_pending = 0;
        m_epoch = (m_epoch + 1) % 256;
        m_valid = 1;
        done_cycle = cycle;
        dones++;
      end
      check(done == m_done_now, "done pulse");
      check(copying == copy_running(), $sformatf("copying %0b", copying));
      check(pending == m_pending, $sformatf("pending %0b, expected %0b", pending, m_pending));
      check(epoch == epoch_t'(m_epoch), $sformatf("epoch %0d, expected %0d", epoch, m_epoch));
      check(model_valid == m_valid, "model valid");
      check(abort == m_abort_next, $sformatf("abort %0b, expected %0b", abort, m_abort_next));
      if (m_abort_next) begin
        m_aborts = (m_aborts == 65535) ? m_aborts : m_aborts + 1;
        aborts_seen++;
      end
      check(abort_count == 16'(m_aborts), "abort count");

      // shadow read answer
      check(shd_ack == (m_read_due || (shd_req && shd_write)), "shadow ack");
      if (m_read_due) begin
        check(shd_err == m_read_err, $sformatf("read refusal %0b, expected %0b", shd_err, m_read_err
              ));
        check(shd_rdata == (m_read_err ? 32'h0 : m_read_data), "read data");
      end

      // copy start
      in_flight_ok = (longint'(cycle) - m_last_read > InFlightCycles) && !evt_read;
      start = m_pending && !m_started && window_open && in_flight_ok && !restart_scheduled
          && !playback && (window_left >= RowCount + CopyLatency);
      if (start) begin
        m_started = 1;
        m_start_cycle = cycle;
        start_cycle = cycle;
      end

      // abort on the cycle after the last open cycle, pulse one cycle later
      m_abort_next = m_open_pending && (!window_open || m_last_open) && m_pending && !m_started;
      if (m_abort_next && start) m_abort_next = 1;
      m_open_pending = window_open && m_pending && !m_started;
      m_last_open = window_left == 1;

      // shadow access
      m_read_due = 0;
      if (shd_req) begin
        slot = row_slot(shd_row);
        if (shd_write) begin
          check(shd_err == ((slot < 0) || m_pending), $sformatf(
                "write refusal %0b row %0d", shd_err, shd_row));
          if (slot >= 0 && !m_pending) mirror[slot][shd_word] = shd_wdata;
        end else begin
          m_read_due  = 1;
          m_read_err  = (slot < 0) || copy_running() || start;
          m_read_data = (slot < 0) ? 0 : mirror[slot][shd_word];
        end
      end

      if (evt_read) m_last_read = cycle;
      if (commit_req && !m_pending) m_pending = 1;
    end
  end

  // stimulus helpers, inputs change on the falling edge
  task automatic tick(int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic shadow_write(int unsigned row, int unsigned word, logic [31:0] data,
                              output bit err);
    shd_req   = 1;
    shd_write = 1;
    shd_row   = row_addr_t'(row);
    shd_word  = 4'(word);
    shd_wdata = data;
    @(posedge clk);
    err = shd_err;
    @(negedge clk);
    shd_req = 0;
  endtask

  task automatic shadow_read(int unsigned row, int unsigned word, output logic [31:0] data,
                             output bit err);
    shd_req   = 1;
    shd_write = 0;
    shd_row   = row_addr_t'(row);
    shd_word  = 4'(word);
    @(negedge clk);
    shd_req = 0;
    @(posedge clk);
    err  = shd_err;
    data = shd_rdata;
    @(negedge clk);
  endtask

  task automatic load_model(int unsigned seed);
    bit err;
    int unsigned state = seed;
    for (int unsigned i = 0; i < RowCount; i++) begin
      for (int unsigned w = 0; w < Words; w++) begin
        state = state * 1103515245 + 12345;
        shadow_write(seq_row(i), w, {state[15:0], 4'(w), 3'(i), 9'(seq_row(i))}, err);
        check(!err, "shadow write accepted");
      end
    end
  endtask

  task automatic request_commit();
    commit_req = 1;
    tick();
    commit_req = 0;
  endtask

  // closed for n cycles, an event read in every fourth cycle when asked
  task automatic gap(int unsigned n, bit events = 0);
    for (int unsigned i = 0; i < n; i++) begin
      window_open = 0;
      window_left = '0;
      evt_read = events && (i % 4 == 0);
      tick();
    end
    evt_read = 0;
  endtask

  task automatic window(int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      window_open = 1;
      window_left = WindowLeftWidth'(n - i);
      tick();
    end
    window_open = 0;
    window_left = '0;
  endtask

  task automatic do_reset();
    rst_n = 0;
    tick(3);
    rst_n = 1;
  endtask

  task automatic expect_commit_done(int unsigned done_before);
    check(dones == done_before + 1, $sformatf(
          "commits done %0d, expected %0d", dones, done_before + 1));
  endtask

  // tests
  task automatic test_last_cycle();
    int unsigned done_before;
    longint open_cycle;
    load_model(1);
    gap(40);
    done_before = dones;
    commit_req  = 1;
    gap(1);
    commit_req = 0;
    open_cycle = cycle + 1;
    window(320);
    check(start_cycle == open_cycle, $sformatf(
          "start %0d cycles after the window opened", start_cycle - open_cycle));
    check(first_row_cycle == start_cycle + CopyLatency, "first row after start");
    expect_commit_done(done_before);
    check(aborts_seen == 0, "no abort");
  endtask

  task automatic test_abort_retry();
    int unsigned done_before = dones;
    load_model(2);
    gap(30);
    request_commit();
    gap(30);
    window(RowCount - 1);
    gap(8);
    check(aborts_seen == 1 && abort_count == 1, "one abort for the short window");
    check(pending, "still pending after abort");
    check(dones == done_before, "nothing copied");
    window(320);
    gap(4);
    expect_commit_done(done_before);
    check(!pending && model_valid, "retry completed");
  endtask

  task automatic test_exact_window();
    int unsigned done_before = dones;
    load_model(3);
    gap(30);
    request_commit();
    gap(30);
    window(RowCount + CopyLatency);
    gap(8);
    expect_commit_done(done_before);
    check(aborts_seen == 0, "no abort in an exact window");
  endtask

  task automatic test_short_window();
    int unsigned done_before = dones;
    load_model(4);
    gap(30);
    request_commit();
    gap(30);
    window(RowCount + CopyLatency - 1);
    gap(8);
    check(dones == done_before && aborts_seen == 1, "one cycle short aborts");
    window(RowCount + CopyLatency);
    gap(8);
    expect_commit_done(done_before);
  endtask

  task automatic test_refusals();
    bit err;
    logic [31:0] data;
    load_model(5);
    // reads of rows that do not exist
    shadow_read(261, 0, data, err);
    check(err, "read of row 261 refused");
    shadow_write(511, 3, 32'h1234, err);
    check(err, "write of row 511 refused");
    shadow_read(257, 5, data, err);
    check(!err, "tail read accepted");
    gap(10);
    request_commit();
    // pending: write refused, read accepted
    shadow_write(3, 3, 32'hdead_beef, err);
    check(err, "write while pending refused");
    shadow_read(3, 3, data, err);
    check(!err, "read while pending accepted");
    gap(30);
    fork
      window(320);
      begin
        wait (copying);
        tick(5);
        shadow_write(10, 1, 32'hcafe_f00d, err);
        check(err, "write while copying refused");
        shadow_read(10, 1, data, err);
        check(err && data == 0, "read while copying refused and zero");
        shadow_read(258, 1, data, err);
        check(err, "tail read while copying refused");
      end
    join
    gap(4);
    shadow_read(10, 1, data, err);
    check(!err, "read after the copy accepted");
    shadow_write(10, 1, 32'h0bad_cafe, err);
    check(!err, "write after the copy accepted");
  endtask

  task automatic test_cycle_count();
    longint open_cycle;
    int unsigned done_before = dones;
    load_model(6);
    request_commit();
    // events up to the slot done_before the window opens
    gap(200, 1);
    open_cycle = cycle + 1;
    window(320);
    gap(4);
    expect_commit_done(done_before);
    check(rows_seen == RowCount, $sformatf("%0d rows copied", rows_seen));
    check(last_row_cycle - first_row_cycle + 1 == RowCount, "rows back to back");
    $display("commit: start %0d, last row %0d, done %0d cycles after the window opened",
             start_cycle - open_cycle, last_row_cycle - open_cycle, done_cycle - open_cycle);
    check(done_cycle - open_cycle + 1 <= 300, "commit completes within 300 cycles");
  endtask

  task automatic test_bus_rows();
    for (int k = 0; k < 3; k++) begin
      int unsigned done_before = dones;
      load_model(10 + k);
      rows_seen = 0;
      request_commit();
      gap(25);
      window(300);
      gap(4);
      expect_commit_done(done_before);
      check(rows_seen == RowCount, "every row on the bus");
    end
  endtask

  task automatic test_epoch_wrap();
    load_model(7);
    for (int k = 0; k < 258; k++) begin
      gap(4);
      request_commit();
      gap(25);
      window(RowCount + CopyLatency + (k % 7));
    end
    gap(4);
    check(dones == 258, "258 commits");
    check(epoch == 8'd2, "epoch wrapped to 2");
    check(model_valid, "model valid after wrap");
  endtask

  task automatic test_reset_copy();
    load_model(8);
    request_commit();
    gap(30);
    fork
      window(320);
      begin
        wait (copying);
        tick(100);
        do_reset();
        // first cycle after reset
        commit_req = 1;
        tick();
        commit_req = 0;
      end
    join
    check(!model_valid && epoch == 0, "reset clears the model state");
    check(pending, "request in the first cycle after reset is pending");
    gap(10);
    window(320);
    gap(4);
    check(model_valid && epoch == 1 && dones == 1, "commit after reset");
  endtask

  task automatic test_holdoff();
    load_model(9);
    request_commit();
    gap(30);
    restart_scheduled = 1;
    fork
      window(600);
      begin
        tick(100);
        check(!copying && pending, "restart scheduled holds the start");
        restart_scheduled = 0;
        playback = 1;
        tick(100);
        check(!copying && pending, "playback holds the start");
        playback = 0;
        tick(2);
        check(copying, "start once both are clear");
      end
    join
    gap(4);
    check(dones == 1, "one commit");
    // a window too short once the holds clear
    load_model(19);
    request_commit();
    gap(30);
    playback = 1;
    fork
      window(400);
      begin
        tick(140);
        playback = 0;
      end
    join
    gap(4);
    check(dones == 1 && aborts_seen == 1, "left too short after the hold, so abort");
  endtask

  task automatic test_abort_saturate();
    request_commit();
    gap(2);
    for (int k = 0; k < 65540; k++) begin
      window(1);
      gap(1);
    end
    gap(3);
    check(aborts_seen == 65540, "every short window aborts");
    check(abort_count == 16'hFFFF, "abort count saturates");
  endtask

  task automatic test_late_event();
    int unsigned done_before = dones;
    longint open_cycle;
    load_model(21);
    request_commit();
    gap(40);
    open_cycle = cycle + 1;
    fork
      window(320);
      begin
        evt_read = 1;
        tick();
        evt_read = 0;
      end
    join
    gap(4);
    expect_commit_done(done_before);
    check(start_cycle == open_cycle + InFlightCycles + 1,
          "an event read in the window holds the start");
  endtask

  // watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "bus_rows";
    do_reset();
    tick(2);
    case (name)
      "last_cycle": test_last_cycle();
      "abort_retry": test_abort_retry();
      "exact_window": test_exact_window();
      "short_window": test_short_window();
      "refusals": test_refusals();
      "cycle_count": test_cycle_count();
      "bus_rows": test_bus_rows();
      "epoch_wrap": test_epoch_wrap();
      "reset_copy": test_reset_copy();
      "holdoff": test_holdoff();
      "abort_saturate": test_abort_saturate();
      "late_event": test_late_event();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $fatal(1, "unknown test");
      end
    endcase
    tick(4);
    if (checks == 0 || errors != 0) begin
      $display("TEST FAILED: %0d checks, %0d errors", checks, errors);
      $fatal(1, "failed");
    end
    $display("TEST PASSED %s: %0d checks", name, checks);
    $finish;
  end

endmodule
