// register map
localparam bit [11:0] RegId = 12'h000;
localparam bit [11:0] RegConfig = 12'h004;
localparam bit [11:0] RegCtrl = 12'h008;
localparam bit [11:0] RegStatus = 12'h00C;
localparam bit [11:0] RegOrbitLen = 12'h010;
localparam bit [11:0] RegResyncDelay = 12'h014;
localparam bit [11:0] RegOutDelay = 12'h018;
localparam bit [11:0] RegLinkEn = 12'h01C;
localparam bit [11:0] RegQuietStart = 12'h020;
localparam bit [11:0] RegQuietLen = 12'h024;
localparam bit [11:0] RegHtThreshold = 12'h028;
localparam bit [11:0] RegDefaultWord = 12'h02C;
localparam bit [11:0] RegDefaultAccept = 12'h030;
localparam bit [11:0] RegMask = 12'h034;
localparam bit [11:0] RegVeto = 12'h038;
localparam bit [11:0] RegDr2Shift = 12'h03C;
localparam bit [11:0] RegIntCause = 12'h040;
localparam bit [11:0] RegIntEnable = 12'h044;
localparam bit [11:0] RegEpoch = 12'h048;
localparam bit [11:0] RegAbortCount = 12'h04C;
localparam bit [11:0] RegEventCount = 12'h050;
localparam bit [11:0] RegErrorCount = 12'h054;
localparam bit [11:0] RegOrbitCount = 12'h058;
localparam bit [11:0] RegCrossing = 12'h05C;
localparam bit [11:0] RegModelAddr = 12'h060;
localparam bit [11:0] RegModelData = 12'h064;
localparam bit [11:0] RegLinkStatus = 12'h080;
localparam bit [11:0] RegLinkErrors = 12'h090;
localparam bit [11:0] RegPrescale = 12'h100;
localparam bit [11:0] RegSine = 12'h400;
localparam bit [11:0] RegMonWindow = 12'h800;
localparam bit [11:0] RegMonSeq = 12'h804;
localparam bit [11:0] RegMonEvents = 12'h808;
localparam bit [11:0] RegMonErrors = 12'h80C;
localparam bit [11:0] RegMonRaw = 12'h900;
localparam bit [11:0] RegMonPass = 12'h980;
localparam bit [11:0] RegSpyCtrl = 12'hA00;
localparam bit [11:0] RegSpyStatus = 12'hA04;
localparam bit [11:0] RegSpyFirst = 12'hA08;
localparam bit [11:0] RegSpyStart = 12'hA0C;
localparam bit [11:0] RegSpyLen = 12'hA10;

localparam bit [31:0] CtrlEnable = 32'h1;
localparam bit [31:0] CtrlResync = 32'h2;
localparam bit [31:0] CtrlCommit = 32'h4;

localparam bit [31:0] SpyArm = 32'h01;
localparam bit [31:0] SpyStop = 32'h02;
localparam bit [31:0] SpyStopOnError = 32'h04;
localparam bit [31:0] SpyRead = 32'h08;
localparam bit [31:0] SpyPlay = 32'h10;
localparam int SpyDepth = 512;
localparam int SpyBeats = 18;

// rising edges from the release of rst_ni to the end of reset
localparam int ResetExitEdges = 3;

`include "nb_tb_bench.svh"

localparam int RecordWidth = BeatsPerEvent * TbLinkWidth;
localparam bit [3:0] LinkEnAll = 4'((1 << TbLinks) - 1);

// error cause bits, in the order of err_cause_t
localparam int CauseFraming = 0;
localparam int CauseMissing = 1;
localparam int CauseLate = 2;
localparam int CauseMisaligned = 3;
localparam int CauseResync = 4;
localparam int CauseModel = 5;

typedef enum int {
  FaultNone,
  FaultAbsent,
  FaultMisalign,
  FaultSkipBeat,
  FaultLate,
  FaultBeatOrder,
  FaultBeatId,
  FaultNoLast
} fault_e;

typedef struct {
  bit                   valid;
  bit [TbLinkWidth-1:0] data;
  bit [1:0]             beat;
  bit [11:0]            crossing;
  bit                   last;
} beat_t;

typedef struct {
  longint    slot;
  longint    read_cycle;
  longint    due;
  longint    last_beat;
  bit [11:0] crossing;
  bit [31:0] word;
  bit        accept;
  bit        error;
  bit [7:0]  epoch;
  bit [71:0] score;
  bit        check_score;
  // the word and accept of an event evaluated by a model with unwritten words
  bit        word_unknown;
  bit        playback;
  bit [31:0] due_vector;
  // Algorithms whose word bit the test checks itself, because a PRESCALE write that meets the
  // event may fall either side of it. The words for due bit 0 and 1 of that algorithm sit in
  // bits 31:0 and 63:32, with their accepts in bits 0 and 1.
  bit [31:0] free;
  bit [63:0] free_words;
  bit [1:0]  free_accept;
} expect_t;

// one captured event as the spy keeps it
typedef struct {
  longint      slot;
  bit [1023:0] payload;
  bit [11:0]   crossing;
  bit [5:0]    cause;
  bit [3:0]    link_error;
  bit [7:0]    epoch;
  bit          accept;
  bit          error;
  bit [31:0]   word;
  bit [31:0]   due;
  bit          word_unknown;
} spy_entry_t;

typedef struct {
  bit [63:0] data;
  bit        last;
  int        entry;
  int        beat;
} spy_beat_t;

typedef struct {
  bit          valid;
  logic [31:0] word;
  logic        accept;
  logic        error;
  logic        playback;
  logic [11:0] crossing;
  logic [7:0]  epoch;
  logic [71:0] score;
} observed_t;

typedef bit [511:0] row_t;

class nb_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed * 64'h9E3779B97F4A7C15 + 64'h2545F4914F6CDD1D;
    if (state == 0) state = 1;
  endfunction

  function longint unsigned next();
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    return state * 64'h2545F4914F6CDD1D;
  endfunction

  function int unsigned below(int unsigned bound);
    longint unsigned value;
    value = next() >> 20;
    return int'(value % longint'(bound));
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function bit [31:0] word();
    longint unsigned value;
    value = next();
    return value[63:32];
  endfunction
endclass

// expected snapshot registers, from the model at the window end
class nb_mon_snapshot;
  longint slot;
  longint change;
  int     window_orbits;
  int     value[bit      [11:0]];
endclass

// one model, as rows in commit order
class nb_ensemble;
  int   rows[$];
  row_t data[$];

  function void add(int row, row_t value);
    rows.push_back(row);
    data.push_back(value);
  endfunction

  function bit load(string path);
    int   fd;
    int   row;
    row_t value;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while ($fscanf(fd, "%d %h\n", row, value) == 2) add(row, value);
    $fclose(fd);
    return rows.size() > 0;
  endfunction
endclass
