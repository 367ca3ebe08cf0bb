package tb_spy_pkg;
  import nb_pkg::*;

  localparam int Entries = 512;
  localparam int BeatsPerEntry = 18;

  // register map of the spy
  localparam int AddrCtrl = 'hA00;
  localparam int AddrStatus = 'hA04;
  localparam int AddrFirst = 'hA08;
  localparam int AddrStart = 'hA0C;
  localparam int AddrLen = 'hA10;
  localparam int CtrlArm = 1;
  localparam int CtrlStop = 2;
  localparam int CtrlStopOnError = 4;
  localparam int CtrlRead = 8;
  localparam int CtrlPlay = 16;
  localparam int StatusCommitted = 16;

  typedef enum int {
    ModelIdle,
    ModelRun,
    ModelDrain,
    ModelStopped
  } model_state_e;

  // one event as the pipeline sees it, with its decision
  typedef struct {
    payload_t   payload;
    int         crossing;
    err_cause_t cause;
    link_mask_t link_err;
    bit         playback;
    int         epoch;
    bit         accept;
    bit         error;
    algo_vec_t  word;
    algo_vec_t  due;
  } event_t;

  // seeded generator, independent of the simulator's own
  class rng_t;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int below(int n);
      return int'(next() % n);
    endfunction
  endclass

  // ring index of entry k of a range, which wraps at the number of entries captured
  function automatic int ring_index(int first, int start, int count, int k);
    return (first + (start + k) % count) % Entries;
  endfunction

  // beats of an entry as the readout stream carries them
  function automatic void entry_beats(event_t e, output logic [63:0] beat[BeatsPerEntry]);
    for (int k = 0; k < 16; k++) beat[k] = e.payload[64*k+:64];
    beat[16] = '0;
    beat[16][11:0] = 12'(e.crossing);
    beat[16][16] = e.cause.framing;
    beat[16][17] = e.cause.missing;
    beat[16][18] = e.cause.misaligned;
    beat[16][19] = e.cause.late;
    beat[16][20] = e.cause.resync;
    beat[16][21] = e.cause.model;
    beat[16][27:24] = e.link_err;
    beat[16][39:32] = 8'(e.epoch);
    beat[16][40] = e.accept;
    beat[16][41] = e.error;
    beat[17] = {e.due, e.word};
  endfunction

  // transaction-level model of the spy registers and ring
  class spy_model;
    event_t       ring         [Entries];
    model_state_e state                   = ModelIdle;
    bit           stop_on_error           = 1'b1;
    bit           reading                 = 1'b0;
    bit           playing                 = 1'b0;
    int           count                   = 0;
    int           first                   = 0;
    int           next_index              = 0;
    int           start                   = 0;
    int           len                     = 0;
    int           last_decision           = -1;
    int           stop_cycle              = -1;
    bit           committed               = 1'b0;

    // a readout or playback still shows as running in the cycle of its last beat or hand-over
    int           reading_end             = -10;
    int           playing_end             = -10;

    // an event read in cycle r shows in the status registers from cycle r + 2
    int           capture_cycle           = -10;
    int           count_before            = 0;
    int           first_before            = 0;
    model_state_e state_before            = ModelIdle;

    function void reset();
      state = ModelIdle;
      stop_on_error = 1'b1;
      reading = 1'b0;
      playing = 1'b0;
      count = 0;
      first = 0;
      next_index = 0;
      start = 0;
      len = 0;
      last_decision = -1;
      stop_cycle = -1;
      capture_cycle = -10;
      committed = 1'b0;
      reading_end = -10;
      playing_end = -10;
    endfunction

    function int range_index(int k);
      return ring_index(first, start, count, k);
    endfunction

    // a range must start at a captured entry and hold no more than the entries captured
    function bit range_refused();
      return (len == 0) || (start >= count) || (len > count);
    endfunction

    function bit reading_at(int cycle);
      return reading || (cycle == reading_end);
    endfunction

    function bit playing_at(int cycle);
      return playing || (cycle == playing_end);
    endfunction

    // expected answer of one access; returns the error flag
    function bit answer(bit write, int addr, int data, bit running, int cycle, output int rdata);
      int cmds;
      int shown_count;
      int shown_first;
      model_state_e shown_state;
      bit shown_reading;
      bit shown_playing;
      bit busy_now;
      rdata = 0;
      shown_reading = reading_at(cycle);
      shown_playing = playing_at(cycle);
      busy_now = shown_reading || shown_playing;
      shown_count = count;
      shown_first = first;
      shown_state = state;
      if (cycle <= capture_cycle + 1) begin
        shown_count = count_before;
        shown_first = first_before;
        shown_state = state_before;
      end
      case (addr)
        AddrCtrl: begin
          if (!write) begin
            rdata = stop_on_error ? CtrlStopOnError : 0;
            return 1'b0;
          end
          cmds = (data & CtrlArm ? 1 : 0) + (data & CtrlStop ? 1 : 0) + (data & CtrlRead ? 1 : 0)
              + (data & CtrlPlay ? 1 : 0);
          if (cmds > 1) return 1'b1;
          if ((data & CtrlArm) && busy_now) return 1'b1;
          if ((data & CtrlRead) && (state != ModelStopped || busy_now || range_refused()))
            return 1'b1;
          if ((data & CtrlPlay) && (state != ModelStopped || busy_now || range_refused() || !running))
          begin
            return 1'b1;
          end
          return 1'b0;
        end
        AddrStatus: begin
          if (!write) begin
            rdata = (shown_state == ModelRun ? 1 : 0) | (shown_state == ModelStopped ? 2 : 0)
                | (shown_reading ? 4 : 0) | (shown_playing ? 8 : 0)
                | (committed ? StatusCommitted : 0) | (shown_count << 16);
          end
          return 1'b0;
        end
        AddrFirst: begin
          if (!write) rdata = shown_first;
          return 1'b0;
        end
        AddrStart: begin
          if (!write) rdata = start;
          return 1'b0;
        end
        AddrLen: begin
          if (!write) begin
            rdata = len;
            return 1'b0;
          end
          return ((data & 'h3FF) == 0) || ((data & 'h3FF) > Entries);
        end
        default: return 1'b1;
      endcase
    endfunction

    // register effects, seen from the next cycle
    function void apply_write(int addr, int data, int cycle);
      case (addr)
        AddrCtrl: begin
          stop_on_error = (data & CtrlStopOnError) != 0;
          if (data & CtrlArm) begin
            committed = 1'b0;
            state = ModelRun;
            count = 0;
            first = 0;
            next_index = 0;
            last_decision = -1;
            capture_cycle = -10;
          end
          if ((data & CtrlStop) && state == ModelRun) begin
            state = ModelDrain;
            stop_cycle = cycle;
          end
          if (data & CtrlRead) reading = 1'b1;
          if (data & CtrlPlay) playing = 1'b1;
        end
        AddrStart: start = data & 'h1FF;
        AddrLen:   len = data & 'h3FF;
        default:   ;
      endcase
    endfunction

    // a completed commit, after the register access of its cycle. An ARM in the same cycle wins,
    // because every event of that capture is read after the commit.
    function void commit_done(bit armed_now);
      if (!armed_now) committed = 1'b1;
    endfunction

    // an event read in cycle r, with the state of that cycle before its commands
    function void read_event(event_t e, int r, int decision_delay);
      if (state != ModelRun || e.playback) return;
      capture_cycle = r;
      count_before = count;
      first_before = first;
      state_before = state;
      ring[next_index] = e;
      next_index = (next_index + 1) % Entries;
      if (count == Entries) first = (first + 1) % Entries;
      else count++;
      last_decision = r + decision_delay;
      if (stop_on_error && e.cause != 0) begin
        state = ModelDrain;
        stop_cycle = r;
      end
    endfunction
  endclass

endpackage
