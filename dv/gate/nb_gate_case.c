/* register writes, events and the reference model's decisions for the
   gate-level event test, written as text files for a simulator without DPI */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "nb_model.h"
#include "nb_regs.h"

enum {
  BUILD_OBJECT = 0,
  ROW_WORDS = 16,
  ROW_BIAS = 256,
  ROW_CUTS = 257,
  ORBIT_LEN = 100,
  QUIET_START = 0,
  QUIET_LEN = 80,
  RESYNC_DELAY = 20,
  LINKS = 4,
  PAYLOAD_WORDS = 32,
  SINE_ENTRIES = 256,
  ALGOS = 32,
  CLASSES = 4,
  GATHER = 8,
  NODES = 31,
  LEAVES = 32,
  OBJ_FEATURES = 48
};

static const double PI = 3.141592653589793;

static uint64_t rng_state;

static uint32_t rng_word(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 16);
}

static int rng_range(int low, int high) { return low + (int)(rng_word() % (uint32_t)(high - low + 1)); }

static FILE *commands;

static void reg_write(unsigned addr, uint32_t data) {
  fprintf(commands, "w %03x %08x\n", addr, data);
  nbm_reg_write((int)addr, (int)data);
}

static void set_field(uint32_t *row, int low, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u) row[bit / 32] |= mask;
    else row[bit / 32] &= ~mask;
  }
}

static void write_row(int row, const uint32_t *data) {
  reg_write(NB_MODEL_ADDR_OFFSET, (uint32_t)row << 4);
  for (int w = 0; w < ROW_WORDS; w++) reg_write(NB_MODEL_DATA_OFFSET, data[w]);
}

int main(int argc, char **argv) {
  if (argc != 5) {
    fprintf(stderr, "usage: %s num_trees events seed out_dir\n", argv[0]);
    return 2;
  }
  int num_trees = atoi(argv[1]);
  int num_events = atoi(argv[2]);
  rng_state = strtoull(argv[3], NULL, 0) | 1u;
  const char *dir = argv[4];
  char path[4096];

  if (num_trees < 4 || num_trees > 128 || num_trees % 4 != 0 || num_events < 1 ||
      num_events > ORBIT_LEN - QUIET_LEN) {
    fprintf(stderr, "nb_gate_case: %d trees and %d events do not fit one orbit\n", num_trees,
            num_events);
    return 2;
  }

  snprintf(path, sizeof(path), "%s/commands.txt", dir);
  commands = fopen(path, "w");
  snprintf(path, sizeof(path), "%s/events.txt", dir);
  FILE *events = fopen(path, "w");
  if (commands == NULL || events == NULL) {
    fprintf(stderr, "nb_gate_case: cannot write to %s\n", dir);
    return 1;
  }

  nbm_init(BUILD_OBJECT, num_trees);

  /* timing, written while the block is disabled */
  reg_write(NB_ORBIT_LEN_OFFSET, ORBIT_LEN);
  reg_write(NB_RESYNC_DELAY_OFFSET, RESYNC_DELAY);
  reg_write(NB_OUT_DELAY_OFFSET, 0);
  reg_write(NB_LINK_EN_OFFSET, 0xF);
  reg_write(NB_QUIET_START_OFFSET, QUIET_START);
  reg_write(NB_QUIET_LEN_OFFSET, QUIET_LEN);

  /* sine table and decision registers */
  for (int i = 0; i < SINE_ENTRIES; i++)
    reg_write(NB_SINE_OFFSET(i),
              (uint32_t)floor(65535.0 * sin(2.0 * PI * (4.0 * i + 2.0) / 4096.0) + 0.5));
  reg_write(NB_HT_THRESHOLD_OFFSET, (uint32_t)rng_range(0, 3000));
  reg_write(NB_DEFAULT_WORD_OFFSET, rng_word());
  reg_write(NB_DEFAULT_ACCEPT_OFFSET, rng_word() & 1u);
  uint32_t mask = rng_word() & rng_word() & rng_word();
  reg_write(NB_MASK_OFFSET, mask);
  reg_write(NB_VETO_OFFSET, rng_word() & rng_word() & rng_word() & ~mask);
  for (int a = 0; a < ALGOS; a++) reg_write(NB_PRESCALE_OFFSET(a), (uint32_t)rng_range(0, 3));

  /* random trees on the object features with thresholds in the ranges of
     the feature codes, and biases and cuts near the scores they give */
  uint32_t row[ROW_WORDS];
  for (int t = 0; t < num_trees; t++) {
    uint32_t record[2 * ROW_WORDS];
    memset(record, 0, sizeof(record));
    for (int g = 0; g < GATHER; g++) set_field(record, 6 * g, 6, (uint32_t)rng_range(0, OBJ_FEATURES - 1));
    for (int n = 0; n < NODES; n++) {
      uint32_t threshold;
      switch (rng_word() % 4u) {
        case 0: threshold = rng_word() % 4096u; break;
        case 1: threshold = 32768u - 2048u + rng_word() % 4096u; break;
        case 2: threshold = rng_word() % 16u; break;
        default: threshold = rng_word() & 0xFFFFu; break;
      }
      set_field(record, 48 + 3 * n, 3, rng_word() & 7u);
      set_field(record, 141 + 16 * n, 16, threshold);
    }
    for (int m = 0; m < LEAVES; m++) set_field(record, 637 + 12 * m, 12, rng_word() & 0xFFFu);
    set_field(record, 1021, 2, rng_word() & 3u);
    write_row(2 * t, record);
    write_row(2 * t + 1, record + ROW_WORDS);
  }
  memset(row, 0, sizeof(row));
  for (int c = 0; c < CLASSES; c++) set_field(row, 18 * c, 18, (uint32_t)rng_range(-2000, 2000));
  write_row(ROW_BIAS, row);
  for (int r = 0; r < 4; r++) {
    memset(row, 0, sizeof(row));
    for (int k = 0; k < 8; k++) {
      set_field(row, 64 * k, 18, (uint32_t)rng_range(-4000, 4000));
      set_field(row, 64 * k + 18, 2, rng_word() & 3u);
      set_field(row, 64 * k + 20, 18, (uint32_t)rng_range(-4000, 4000));
      set_field(row, 64 * k + 38, 2, rng_word() & 3u);
      set_field(row, 64 * k + 40, 1, rng_word() & 1u);
    }
    write_row(ROW_CUTS + r, row);
  }

  /* enable, request the commit, then start the run with a pin resync. The
     copy completes inside the quiet window at the start of orbit 0. */
  reg_write(NB_CTRL_OFFSET, NB_CTRL_ENABLE_MASK);
  reg_write(NB_CTRL_OFFSET, NB_CTRL_ENABLE_MASK | NB_CTRL_COMMIT_MASK);
  fprintf(commands, "s %d\n", RESYNC_DELAY);
  fprintf(commands, "p %03x %08x %08x\n", NB_STATUS_OFFSET,
          NB_STATUS_MODEL_VALID_MASK | NB_STATUS_EPOCH_MASK,
          NB_STATUS_MODEL_VALID_MASK | (1u << NB_STATUS_EPOCH_SHIFT));
  nbm_commit();

  /* events in the slots after the window, each with its expected decision */
  for (int e = 0; e < num_events; e++) {
    uint32_t payload[PAYLOAD_WORDS];
    uint32_t word = 0;
    uint32_t scores[3] = {0, 0, 0};
    uint32_t due = 0;
    uint32_t due_in = 0;
    svBit accept = 0;
    svBit error = 0;
    int epoch = 0;
    for (int i = 0; i < PAYLOAD_WORDS; i++) payload[i] = rng_word();
    for (int o = 0; o < 16; o++) payload[2 * o] = (payload[2 * o] & 0xFFFF0000u) | (rng_word() % 4000u);
    nbm_event(payload, 0, 0, &due_in, &word, &accept, &error, &epoch, scores, &due);
    fprintf(events, "%03x ", QUIET_START + QUIET_LEN + e);
    for (int i = PAYLOAD_WORDS - 1; i >= 0; i--) fprintf(events, "%08x", payload[i]);
    fprintf(events, " %08x %x %x %02x %02x%08x%08x\n", word, accept, error, epoch, scores[2] & 0xFFu,
            scores[1], scores[0]);
  }

  fclose(commands);
  fclose(events);
  return 0;
}
