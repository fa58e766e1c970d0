#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "apf_model.h"
#include "apf_model_state.h"

// Checks of the full tables only
#ifdef APF_SMALL
#define FULL_SIZES 0
#else
#define FULL_SIZES 1
#endif

// EXPECTED REGISTER VALUES
#define HWCFG_EXPECTED 0xFu
#define CTRL_EXPECTED 0xFF3u
#define CTRL_ALL_EXPECTED 0xFF3u
#define LEVELS_EXPECTED 0x2222u
#define STRIDE_AND_STREAM 0x333u
#define SWEEP_BIT 0x100u
#define SWEEP_DONE_CYCLES 4100  // both table sweeps are over
#define SWEEP_LONGEST (SPATIAL_SWEEP_CYCLES > CORR_SWEEP_CYCLES ? SPATIAL_SWEEP_CYCLES : CORR_SWEEP_CYCLES)

static int passed;
static int failed;
static int mesh_level;
static uint64_t filler_index;

// CHECKS
static void expect(int condition, const char *name) {
  if (condition) {
    passed++;
    return;
  }
  failed++;
  printf("FAIL %s (%s)\n", name, apf_model_last_error());
}

static void expect_value(uint64_t got, uint64_t want, const char *name) {
  if (got == want) {
    passed++;
    return;
  }
  failed++;
  printf("FAIL %s: got 0x%llx, want 0x%llx\n", name, (unsigned long long)got, (unsigned long long)want);
}

// PORT HELPERS
static void end_cycle(void) {
  apf_model_mesh(mesh_level);
  apf_model_end_cycle();
}

static void idle(int cycles) {
  for (int i = 0; i < cycles; i++) end_cycle();
}

static void idle_until(uint64_t cycle) {
  while (m.cycle < cycle) end_cycle();
}

static void start(int exact) {
  apf_model_reset();
  apf_model_set_exact(exact);
  mesh_level = 0;
}

static int write_cycle(uint32_t addr, uint32_t data) {
  int error = apf_model_apb_write(addr, data, 0xF);
  end_cycle();
  return error;
}

static int read_status(uint32_t addr, uint32_t *data) {
  int result = apf_model_apb_read(addr, data);
  end_cycle();
  return result;
}

// Counter lag of the specification, counted from the intake FIFO's leave in p + 4
static void settle(void) {
  for (int i = 0; i < 9; i++) end_cycle();
}

static void expect_read(uint32_t addr, uint32_t want, const char *name) {
  uint32_t data;
  int result;
  if (addr >= 0x200) settle();
  result = read_status(addr, &data);
  expect_value((uint64_t)result, 0, name);
  expect_value(data, want, name);
}

static void access_at(uint64_t pc, uint64_t addr, int large_page) {
  apf_model_train(0, pc, addr, 0, large_page);
  end_cycle();
}

static int issue_cycle(uint64_t line, int fill, int conf) {
  int error = apf_model_issue(line, fill, 0, conf);
  end_cycle();
  return error;
}

static void fill_cycle(uint64_t line) {
  apf_model_feedback(0, line, 0, 0, 0);
  end_cycle();
}

// One access on a PC of its own, on a line of its own
static void filler(int kind) {
  apf_model_train(0, 0x100000 + 4 * filler_index, 0x10000000 + 64 * filler_index, kind, 0);
  filler_index++;
}

// Accesses base + 64 * i for i in first..last, one a cycle, in a 2 MiB region
static void stream(uint64_t pc, uint64_t base, int first, int last) {
  for (int i = first; i <= last; i++) access_at(pc, base + 64 * (uint64_t)i, 1);
}

// Candidate j of such a stream from access 2 on (reset rows, level 2)
static int stream_conf(int j) { return j <= 6 ? 1 : j <= 10 ? 2 : 3; }

// REGISTERS
static void test_reset_values(void) {
  static const uint32_t table[][2] = {
      {0x000, 0x41504601}, {0x004, HWCFG_EXPECTED}, {0x008, CTRL_EXPECTED}, {0x00C, 0x0}, {0x014, LEVELS_EXPECTED},
      {0x018, 0x4130},     {0x01C, 0x01000020}, {0x020, 0x1000},     {0x024, 0x402080C0}, {0x028, 0x04004020},
      {0x02C, 0x1244},     {0x030, 0x1},        {0x100, 0x10410},    {0x104, 0x10104},    {0x108, 0x10208},
      {0x10C, 0x10410},    {0x110, 0x10620},    {0x114, 0x10840},    {0x200, 0},          {0x204, 0},
      {0x208, 0},          {0x20C, 0},          {0x210, 0},          {0x300, 0},          {0x304, 0},
      {0x308, 0},          {0x30C, 0},          {0x318, 0},          {0x31C, 0},
  };
  start(0);
  for (unsigned i = 0; i < sizeof table / sizeof table[0]; i++) {
    char name[64];
    snprintf(name, sizeof name, "reset value at 0x%03x", table[i][0]);
    expect_read(table[i][0], table[i][1], name);
  }

  // Blocks of the stream, spatial and correlation engines
  for (uint32_t e = 1; e < 4; e++) {
    const uint32_t rows[] = {0x10410, 0x10104, e == 3 ? 0x10108u : 0x10208u, 0x10410, 0x10620, 0x10840};
    for (uint32_t r = 0; r < 6; r++) {
      char name[64];
      snprintf(name, sizeof name, "engine %u row %u reset value", e, r);
      expect_read(0x100 + 0x20 * e + 4 * r, rows[r], name);
    }
    for (uint32_t c = 0; c < 5; c++) {
      char name[64];
      snprintf(name, sizeof name, "engine %u counter %u reset value", e, c);
      expect_read(0x200 + 0x40 * e + 4 * c, 0, name);
    }
  }
  expect_read(0x034, 0x208, "STREAM reset value");

  // Epoch registers read zero until the first epoch ends
  for (uint32_t addr = 0x400; addr <= 0x448; addr += 4) {
    char name[64];
    snprintf(name, sizeof name, "epoch register 0x%03x reset value", addr);
    expect_read(addr, 0, name);
  }

  static const uint32_t unpredictable[] = {0x214, 0x218, 0x21C, 0x220, 0x310, 0x314, 0x2D4, 0x2E0};
  for (unsigned i = 0; i < sizeof unpredictable / sizeof unpredictable[0]; i++) {
    uint32_t data;
    expect_value((uint64_t)read_status(unpredictable[i], &data), 2, "drop and age-out counters unpredictable");
  }

  uint32_t data;
  start(0);
  expect_value((uint64_t)read_status(0x010, &data), 2, "STATUS unchecked right after reset");
  idle(40);
  expect_read(0x010, SWEEP_BIT, "STATUS after reset, table sweep running");
  idle(SWEEP_DONE_CYCLES);
  expect_read(0x010, 0, "STATUS after the table sweep");
}

static void test_apb_errors(void) {
  static const uint32_t unmapped[] = {0x002, 0x038, 0x118, 0x11C, 0x138, 0x13C, 0x158, 0x15C, 0x178,
                                      0x17C, 0x180, 0x224, 0x264, 0x2A4, 0x2E4, 0x320, 0x3FC, 0x44C,
                                      0x450, 0x4FC, 0xFFC};
  uint32_t data;
  start(0);
  for (unsigned i = 0; i < sizeof unmapped / sizeof unmapped[0]; i++) {
    char name[64];
    snprintf(name, sizeof name, "read of unmapped 0x%03x", unmapped[i]);
    data = 1;
    expect_value((uint64_t)read_status(unmapped[i], &data), 1, name);
    expect_value(data, 0, name);
    expect_value((uint64_t)write_cycle(unmapped[i], 0x10410), 1, name);
  }
  static const uint32_t read_only[] = {0x000, 0x004, 0x010, 0x014, 0x200, 0x210, 0x220, 0x290, 0x2D0,
                                       0x300, 0x318, 0x31C, 0x400, 0x43C, 0x440, 0x448};
  for (unsigned i = 0; i < sizeof read_only / sizeof read_only[0]; i++)
    expect_value((uint64_t)write_cycle(read_only[i], 0), 1, "write of a read-only register");

  expect_value((uint64_t)apf_model_apb_write(0x008, 0x0, 0x7), 1, "partial write");
  end_cycle();
  expect_read(0x008, CTRL_EXPECTED, "partial write changes nothing");

  static const uint32_t bad[][2] = {
      {0x018, 0x4100},     {0x018, 0x4131},     {0x01C, 0x01000000}, {0x01C, 0x00000020},
      {0x020, 1023},       {0x020, 65537},      {0x024, 0x1A20C880}, {0x028, 0x04003000},
      {0x028, 0x00003020}, {0x02C, 0x1245},     {0x02C, 0x5244},     {0x030, 0x0},
      {0x100, 0x10400},    {0x100, 0x10441},    {0x104, 0x10004},    {0x114, 0x10940},
  };
  for (unsigned i = 0; i < sizeof bad / sizeof bad[0]; i++) {
    char name[64];
    snprintf(name, sizeof name, "out of range 0x%08x at 0x%03x", bad[i][1], bad[i][0]);
    expect_value((uint64_t)write_cycle(bad[i][0], bad[i][1]), 1, name);
  }
  expect_read(0x018, 0x4130, "ISSUE unchanged after bad writes");
  expect_read(0x024, 0x402080C0, "FBTHR unchanged after bad writes");
  expect_read(0x100, 0x10410, "STATIC unchanged after bad writes");

  static const uint32_t good[][3] = {
      {0x018, 0xFFFF8030, 0x0030},  {0x018, 0x7301, 0x7301},     {0x020, 1024, 1024},
      {0x020, 65536, 65536},        {0x024, 0x1A208080, 0x1A208080}, {0x02C, 0x4444, 0x4444},
      {0x030, 3, 3},                {0x100, 0x10840, 0x10840},   {0x104, 0xFFFEF101, 0x00000101},
      {0x008, 0xFFFFFFFF, CTRL_ALL_EXPECTED}, {0x008, 0x0, 0x0},     {0x00C, 0x0, 0x0},
  };
  for (unsigned i = 0; i < sizeof good / sizeof good[0]; i++) {
    char name[64];
    snprintf(name, sizeof name, "write 0x%08x at 0x%03x", good[i][1], good[i][0]);
    expect_value((uint64_t)write_cycle(good[i][0], good[i][1]), 0, name);
    expect_read(good[i][0], good[i][2], name);
  }
  // Stream register and block
  static const uint32_t stream_bad[][2] = {
      {0x034, 0x200}, {0x034, 0x241}, {0x034, 0x008}, {0x120, 0x10400}, {0x134, 0x10941},
  };
  for (unsigned i = 0; i < sizeof stream_bad / sizeof stream_bad[0]; i++) {
    char name[64];
    snprintf(name, sizeof name, "stream out of range 0x%08x at 0x%03x", stream_bad[i][1], stream_bad[i][0]);
    expect_value((uint64_t)write_cycle(stream_bad[i][0], stream_bad[i][1]), 1, name);
  }
  expect_read(0x034, 0x208, "STREAM unchanged after bad writes");
  expect_value((uint64_t)write_cycle(0x250, 0), 1, "stream intake drops are read-only");

  static const uint32_t stream_good[][3] = {
      {0x034, 0xFFFFFF09, 0x309}, {0x034, 0x140, 0x140}, {0x034, 0x201, 0x201},
      {0x120, 0x10101, 0x10101}, {0x134, 0x00140, 0x00140}, {0x008, 0x220, 0x220},
  };
  for (unsigned i = 0; i < sizeof stream_good / sizeof stream_good[0]; i++) {
    char name[64];
    snprintf(name, sizeof name, "stream write 0x%08x at 0x%03x", stream_good[i][1], stream_good[i][0]);
    expect_value((uint64_t)write_cycle(stream_good[i][0], stream_good[i][1]), 0, name);
    expect_read(stream_good[i][0], stream_good[i][2], name);
  }
  expect_read(0x100, 0x10840, "stride STATIC apart from the stream's");
}

// STRIDE ENGINE
static void test_stride_trigger(void) {
  start(1);
  access_at(0x1000, 0x10000, 0);
  access_at(0x1000, 0x10080, 0);
  expect_value((uint64_t)apf_model_outstanding_candidates(), 0, "no trigger before the third access");
  access_at(0x1000, 0x10100, 0);
  expect_value((uint64_t)apf_model_outstanding_candidates(), 4, "A, A+s, A+2s trigger four candidates");
  expect(issue_cycle(0x406, 0, 1) == 0, "first candidate");
  expect(issue_cycle(0x408, 0, 1) == 0, "second candidate");
  expect(issue_cycle(0x40A, 0, 1) == 0, "third candidate");
  expect(issue_cycle(0x40C, 0, 1) == 0, "fourth candidate");
  expect_value((uint64_t)apf_model_outstanding_candidates(), 0, "burst drained");

  access_at(0x1000, 0x10180, 0);
  expect_value((uint64_t)apf_model_outstanding_candidates(), 4, "second trigger runs ahead");
  expect(issue_cycle(0x410, 0, 2) != 0, "out of order issue is caught");
  expect(issue_cycle(0x40E, 0, 2) == 0, "ahead 3 gives k = 4");
  expect(issue_cycle(0x412, 0, 2) == 0, "k = 6");
  expect(issue_cycle(0x414, 0, 2) == 0, "k = 7");
  expect_value((uint64_t)apf_model_outstanding_candidates(), 0, "second burst drained");
}

static void test_stride_region(void) {
  start(1);
  access_at(0x2000, 0x20C00, 0);
  access_at(0x2000, 0x20D00, 0);
  access_at(0x2000, 0x20E00, 0);
  expect_value((uint64_t)apf_model_outstanding_candidates(), 1, "burst stops at the 4 KiB page end");
  access_at(0x2000, 0x20F00, 0);
  expect_value((uint64_t)apf_model_outstanding_candidates(), 1, "ahead still advanced past the page");
  access_at(0x2000, 0x21000, 0);
  expect_value((uint64_t)apf_model_outstanding_candidates(), 5, "new page resets ahead");
  expect(issue_cycle(0x83C, 0, 1) == 0, "last line of the first page");
  expect(issue_cycle(0x844, 0, 3) == 0, "first line of the new page burst");
  expect(issue_cycle(0x848, 0, 3) == 0, "new page k = 2");
  expect(issue_cycle(0x84C, 0, 3) == 0, "new page k = 3");
  expect(issue_cycle(0x850, 0, 3) == 0, "new page k = 4");

  access_at(0x3000, 0x40C00, 1);
  access_at(0x3000, 0x40D00, 1);
  access_at(0x3000, 0x40E00, 1);
  expect_value((uint64_t)apf_model_outstanding_candidates(), 4, "2 MiB region crosses the 4 KiB page");
  expect(issue_cycle(0x103C, 0, 1) == 0, "2 MiB k = 1");
  expect(issue_cycle(0x1040, 0, 1) == 0, "2 MiB k = 2");
  expect(issue_cycle(0x1044, 0, 1) == 0, "2 MiB k = 3");
  expect(issue_cycle(0x1048, 0, 1) == 0, "2 MiB k = 4");

  expect_value((uint64_t)write_cycle(0x008, 0x111), 0, "4 KiB region mode");
  access_at(0x4000, 0x60C00, 1);
  access_at(0x4000, 0x60D00, 1);
  access_at(0x4000, 0x60E00, 1);
  expect_value((uint64_t)apf_model_outstanding_candidates(), 1, "large page in 4 KiB mode stops at the page");
}

static void test_stride_subline(void) {
  start(1);
  access_at(0x4000, 0x50030, 0);
  access_at(0x4000, 0x50050, 0);
  access_at(0x4000, 0x50090, 0);
  expect_value((uint64_t)apf_model_outstanding_candidates(), 4, "stride 32 confirms on the next line");
  expect(issue_cycle(0x1403, 0, 1) == 0, "sub-line step k = 1");
  expect(issue_cycle(0x1404, 0, 1) == 0, "sub-line step k = 2");
  expect(issue_cycle(0x1405, 0, 1) == 0, "sub-line step k = 3");
  expect(issue_cycle(0x1406, 0, 1) == 0, "sub-line step k = 4");

  start(1);
  expect_value((uint64_t)write_cycle(0x030, 2), 0, "confidence threshold 2");
  access_at(0x6000, 0x70000, 0);
  access_at(0x6000, 0x70100, 0);
  access_at(0x6000, 0x70200, 0);
  expect_value((uint64_t)apf_model_outstanding_candidates(), 0, "threshold 2 needs another match");
  access_at(0x6000, 0x70300, 0);
  expect_value((uint64_t)apf_model_outstanding_candidates(), 4, "threshold 2 triggers on the fourth");
}

// Nine PCs in set 5; the ninth evicts way 0, the next allocation way 4
static void test_stride_plru(void) {
  start(1);
  for (uint64_t i = 0; i <= 8; i++) access_at((5 + 32 * i) << 2, 0x100000 * (i + 1), 0);
  access_at(5 << 2, 0x100000 + 0x80, 0);
  access_at(5 << 2, 0x100000 + 0x100, 0);
  expect_value((uint64_t)apf_model_outstanding_candidates(), 0, "first PC was the victim");
  access_at(5 << 2, 0x100000 + 0x180, 0);
  expect_value((uint64_t)apf_model_outstanding_candidates(), 4, "first PC trains again");
  access_at((5 + 32) << 2, 0x200000 + 0x80, 0);
  access_at((5 + 32) << 2, 0x200000 + 0x100, 0);
  expect_value((uint64_t)apf_model_outstanding_candidates(), 8, "second PC kept its entry");
  access_at((5 + 128) << 2, 0x500000 + 0x80, 0);
  access_at((5 + 128) << 2, 0x500000 + 0x100, 0);
  expect_value((uint64_t)apf_model_outstanding_candidates(), 8, "fifth PC was the second victim");
}

// ISSUE CHECKS
static void test_issue_rules(void) {
  uint64_t base = 0x4000000 >> 6;
  start(0);
  stream(0x7000, 0x4000000, 0, 2);
  expect(issue_cycle(base + 100, 0, 1) != 0, "line that is no candidate");
  expect(issue_cycle(base + 3, 0, 1) == 0, "candidate issues");
  expect(issue_cycle(base + 3, 0, 1) != 0, "line in flight");
  fill_cycle(base + 3);
  expect(issue_cycle(base + 3, 0, 1) != 0, "line among the last 64");
  expect(issue_cycle(base + 4, 0, 2) != 0, "wrong confidence");
  expect(issue_cycle(base + 5, 1, 1) != 0, "LLC fill for an L2 candidate");
  expect(apf_model_issue(base + 6, 0, 0, 1) == 0, "candidate issues with its fill done");
  apf_model_feedback(0, base + 6, 0, 0, 0);
  end_cycle();
  fill_cycle(base + 6);
  expect_read(0x30C, 1, "fill done in the handshake cycle is spurious");

  start(0);
  expect_value((uint64_t)write_cycle(0x018, 0x4101), 0, "cap 1");
  idle(5);
  stream(0x7000, 0x4000000, 0, 2);
  expect(issue_cycle(base + 3, 0, 1) == 0, "first request under cap 1");
  expect(issue_cycle(base + 4, 0, 1) != 0, "second request over cap 1");
  fill_cycle(base + 3);
  fill_cycle(base + 4);
  idle(2);
  expect(issue_cycle(base + 5, 0, 1) == 0, "token returned");

  start(0);
  expect_value((uint64_t)write_cycle(0x018, 0x1330), 0, "L2-fill threshold 3, LLC sampling shift 1");
  stream(0x7000, 0x4000000, 0, 2);
  expect(issue_cycle(base + 3, 1, 1) != 0, "first LLC-only load is sampled");
  expect(issue_cycle(base + 4, 0, 1) == 0, "sampled load fills the L2");
  expect(issue_cycle(base + 5, 0, 1) != 0, "second LLC-only load is not sampled");
  expect(issue_cycle(base + 6, 1, 1) == 0, "unsampled load fills the LLC");
}

static void test_counters(void) {
  start(0);
  apf_model_train(0, 0x40, 0x1000, 0, 0);
  apf_model_train(1, 0x40, 0x1010, 0, 0);
  end_cycle();
  access_at(0x40, 0x1020, 0);
  expect_read(0x300, 3, "demand accesses");
  expect_read(0x304, 2, "filtered repeats");

  uint32_t data;
  apf_model_apb_write(0x00C, 0x2, 0xF);
  apf_model_train(0, 0x40, 0x2000, 0, 0);
  end_cycle();
  settle();
  expect_value((uint64_t)read_status(0x300, &data), 2, "access beside a clear is not predicted");
  write_cycle(0x00C, 0x2);
  settle();
  expect_read(0x300, 0, "clear away from events");
  access_at(0x40, 0x3000, 0);
  expect_read(0x300, 1, "counting after a clear");

  for (int kind = 1; kind <= 3; kind++) {
    for (int i = 0; i < kind; i++) {
      apf_model_feedback(kind, 0x77, 0, 0, 0);
      end_cycle();
    }
  }
  apf_model_feedback(1, 0x77, 1, 0, 0);
  end_cycle();
  expect_read(0x204, 3, "useful counts first use and late merge");
  expect_read(0x208, 1, "late");
  expect_read(0x20C, 3, "useless");
  fill_cycle(0x55);
  expect_read(0x30C, 1, "spurious fill done");
  expect_value(apf_model_counter(0x204), 3, "counter query");
  expect_value(apf_model_counter(0x300), 1, "counter query global");
}

// A preloaded counter saturates, and a preload is refused where the forced
// value could race an event or the model predicts no value
static void test_counter_preload(void) {
  start(0);
  access_at(0x40, 0x1000, 0);
  expect_value((uint64_t)apf_model_counter_preload(0x300, 0xFFFFFFFEu), 2, "preload: refused within the counter lag");
  idle(16);
  expect_value((uint64_t)apf_model_counter_preload(0x300, 0xFFFFFFFEu), 0, "preload: demand counter");
  expect_value((uint64_t)apf_model_counter_preload(0x214, 5), 2, "preload: burst drops are not predicted");
  expect_value((uint64_t)apf_model_counter_preload(0x3FC, 5), 1, "preload: no counter");
  expect_read(0x300, 0xFFFFFFFEu, "preload: read back");
  access_at(0x40, 0x2000, 0);
  access_at(0x40, 0x3000, 0);
  expect_read(0x300, 0xFFFFFFFFu, "preload: demand counter saturates");
  expect_value(apf_model_counter(0x300), 0xFFFFFFFFu, "preload: counter query after saturation");
}

static void test_flush(void) {
  uint64_t base = 0x4000000 >> 6;
  start(0);
  stream(0x7000, 0x4000000, 0, 2);
  expect(issue_cycle(base + 3, 0, 1) == 0, "issue before flush");
  idle(2);
  apf_model_apb_write(0x00C, 0x1, 0xF);
  apf_model_feedback(0, base + 3, 0, 0, 0);
  end_cycle();
  expect_read(0x30C, 1, "flush and fill done in one cycle");

  start(1);
  stream(0x7000, 0x4000000, 0, 2);
  idle(10);
  expect_value((uint64_t)write_cycle(0x00C, 0x1), 0, "flush");
  expect_value((uint64_t)apf_model_outstanding_candidates(), 0, "flush leaves nothing due");
  expect(issue_cycle(base + 3, 0, 1) == 0, "kept output register issues");
  expect(issue_cycle(base + 4, 0, 1) != 0, "flushed candidate never issues");

  start(1);
  stream(0x7000, 0x4000000, 0, 2);
  expect_value((uint64_t)write_cycle(0x008, 0x103), 0, "disable the stride engine");
  expect_value((uint64_t)apf_model_outstanding_candidates(), 0, "disable drops the burst");
  expect(issue_cycle(base + 3, 0, 1) == 0, "queued candidate may still issue");
  stream(0x7000, 0x4000000, 3, 6);
  expect_value((uint64_t)apf_model_outstanding_candidates(), 0, "disabled engine does not train");
}

// Line X of a stream stays in flight past 64 later issues, then a second
// stream proposes it again; its fill done decides.
static void run_refetch(int fill_delay, int issue_again) {
  uint64_t base = 0x4000000 >> 6;
  start(1);
  stream(0x7000, 0x4000000, 0, 54);
  expect(issue_cycle(base + 3, 0, 1) == 0, "refetch: X issues");
  for (int j = 4; j <= 70; j++) {
    expect(issue_cycle(base + (uint64_t)j, 0, stream_conf(j)) == 0, "refetch: stream issues");
    fill_cycle(base + (uint64_t)j);
  }
  expect_value((uint64_t)apf_model_outstanding_candidates(), 0, "refetch: first stream drained");

  access_at(0x9000, 0x4000000, 1);
  access_at(0x9000, 0x4000040, 1);
  apf_model_train(0, 0x9000, 0x4000080, 0, 1);
  if (fill_delay == 0) apf_model_feedback(0, base + 3, 0, 0, 0);
  end_cycle();
  if (fill_delay > 0) {
    idle(fill_delay);
    fill_cycle(base + 3);
  }
  expect_value((uint64_t)apf_model_outstanding_candidates(), 3, "refetch: three lines due again");
  if (issue_again) {
    int error = issue_cycle(base + 3, 0, 1);
    if (fill_delay < 48) expect(error == 0, "refetch: X freed around its check may issue");
    else expect(error != 0, "refetch: X freed long after its check is not issued");
  }
  for (int j = 4; j <= 6; j++) expect(issue_cycle(base + (uint64_t)j, 0, 1) == 0, "refetch: lines due again");
  expect_value((uint64_t)apf_model_outstanding_candidates(), 0, "refetch: drained");
}

static void test_refetch(void) {
  run_refetch(0, 1);
  run_refetch(0, 0);
  run_refetch(2, 1);
  run_refetch(2, 0);
  run_refetch(200, 1);
}

static void test_status(void) {
  uint64_t base = 0x4000000 >> 6;
  uint32_t data;
  start(1);
  expect_value((uint64_t)write_cycle(0x01C, 0x00010020), 0, "in-flight timeout 1 tick");
  idle(2);
  stream(0x7000, 0x4000000, 0, 2);
  for (int j = 3; j <= 6; j++) expect(issue_cycle(base + (uint64_t)j, 0, 1) == 0, "status: issue");
  for (int j = 4; j <= 6; j++) fill_cycle(base + (uint64_t)j);
  expect_value((uint64_t)read_status(0x010, &data), 2, "STATUS unchecked while busy");
  idle(40);
  expect_read(0x010, SWEEP_BIT | 0x201, "one in flight and timed out");
  expect_value((uint64_t)write_cycle(0x00C, 0x4), 0, "clear timeout status");
  idle(40);
  expect_read(0x010, SWEEP_BIT | 0x001, "timeout status cleared, no new timeout");
  fill_cycle(base + 3);
  idle(40);
  expect_read(0x010, SWEEP_BIT, "nothing in flight");
}

static void test_status_relaxed(void) {
  uint64_t base = 0x4000000 >> 6;
  uint32_t data;
  start(0);
  stream(0x7000, 0x4000000, 0, 2);
  for (int j = 3; j <= 6; j++) expect(issue_cycle(base + (uint64_t)j, 0, 1) == 0, "relaxed: issue");
  for (int j = 3; j <= 5; j++) fill_cycle(base + (uint64_t)j);
  idle(40);
  expect_read(0x010, SWEEP_BIT | 0x001, "relaxed: one in flight");
  fill_cycle(base + 6);
  stream(0x9000, 0x4000000, 0, 2);
  idle(60);
  expect_read(0x010, SWEEP_BIT, "relaxed: repeated lines explained by the recent-issue filter");
  stream(0x9400, 0x8000000, 0, 2);
  idle(100);
  expect_value((uint64_t)read_status(0x010, &data), 2, "relaxed: a request may wait at a stalled port");
}

// POLLUTION FILTER
static void test_pollution(void) {
  uint64_t victim = 0x12345;
  start(0);
  apf_model_train(0, 0x40, victim << 6, 1, 0);
  apf_model_feedback(0, 0x999, 0, 1, victim);
  end_cycle();
  apf_model_train(0, 0x40, (victim ^ 0x1001) << 6, 1, 0);
  end_cycle();
  apf_model_train(0, 0x40, (victim ^ 0x2002) << 6, 1, 0);
  end_cycle();
  expect_read(0x308, 1, "miss sees only earlier inserts and clears the bit");

  apf_model_feedback(0, 0x999, 0, 1, victim);
  end_cycle();
  apf_model_train(0, 0x40, (victim ^ 0x3003) << 6, 1, 0);
  apf_model_train(1, 0x40, (victim ^ 0x4004) << 6, 1, 0);
  end_cycle();
  expect_read(0x308, 2, "lane 0 tests before lane 1");

  start(0);
  expect_value((uint64_t)write_cycle(0x028, 0x00023020), 0, "clear interval 2");
  apf_model_feedback(0, 0x999, 0, 1, 0x100);
  end_cycle();
  apf_model_feedback(0, 0x999, 0, 1, 0x200);
  end_cycle();
  apf_model_train(0, 0x40, 0x100ull << 6, 1, 0);
  apf_model_train(1, 0x40, 0x200ull << 6, 1, 0);
  end_cycle();
  expect_read(0x308, 0, "second insert clears the filter and is lost");
  apf_model_feedback(0, 0x999, 0, 1, 0x300);
  end_cycle();
  apf_model_train(0, 0x40, 0x300ull << 6, 1, 0);
  end_cycle();
  expect_read(0x308, 1, "insert after the clear");
  expect_read(0x30C, 3, "victim fill dones without a request are spurious");
}

// LEVELS
static void run_epoch(int issues, int first_uses, int late_merges, int misses, int pollution_hits) {
  for (int cycle = 0; cycle < 1024; cycle++) {
    int kind = cycle >= 10 && cycle < 10 + misses ? 1 : 0;
    filler(kind);
    int take = cycle < issues - 1 || (issues > 0 && cycle == 1023);
    if (take) apf_model_issue(0x3000000 + filler_index, 0, 0, 1);
    if (cycle < pollution_hits)
      apf_model_feedback(0, 0x999, 0, 1, (0x10000000 >> 6) + filler_index - 1 + 10);
    else if (cycle >= 100 && cycle < 100 + late_merges)
      apf_model_feedback(1, 0x77, 0, 0, 0);
    else if (cycle >= 200 && cycle < 200 + first_uses)
      apf_model_feedback(2, 0x77, 0, 0, 0);
    end_cycle();
  }
}

static void test_levels(void) {
  uint32_t data;
  start(0);
  filler_index = 0;
  expect_value((uint64_t)write_cycle(0x020, 1024), 0, "epoch 1024");

  run_epoch(40, 0, 0, 0, 0);
  expect_value((uint64_t)apf_model_level(0), 1, "inaccurate steps down");
  expect_value((uint64_t)read_status(0x014, &data), 2, "LEVELS unchecked next to a boundary");
  idle(9);
  expect_read(0x014, 0x1111, "LEVELS after a boundary, unsampled engines decay");
  idle(2);

  run_epoch(40, 40, 0, 0, 0);
  expect_value((uint64_t)apf_model_level(0), 1, "accurate, not late, stays");
  run_epoch(40, 0, 40, 0, 0);
  expect_value((uint64_t)apf_model_level(0), 2, "accurate and late climbs");
  mesh_level = 3;
  run_epoch(40, 0, 40, 0, 0);
  mesh_level = 0;
  expect_value((uint64_t)apf_model_level(0), 1, "mesh ceiling 1 steps down");

  expect_value((uint64_t)write_cycle(0x008, 0x013), 0, "static mode");
  run_epoch(40, 0, 0, 0, 0);
  expect_value((uint64_t)apf_model_level(0), 1, "static engine never moves");
  expect_value((uint64_t)write_cycle(0x008, 0x113), 0, "adaptive mode");
  run_epoch(10, 0, 0, 0, 0);
  expect_value((uint64_t)apf_model_level(0), 1, "too few samples");
  run_epoch(40, 25, 0, 10, 3);
  expect_value((uint64_t)apf_model_level(0), 0, "polluting and not accurate steps down");
  run_epoch(40, 0, 0, 0, 0);
  expect_value((uint64_t)apf_model_level(0), 0, "level floor 0");
  run_epoch(40, 40, 0, 0, 0);
  expect_value((uint64_t)apf_model_level(0), 1, "accurate at level 0 climbs");
  run_epoch(40, 25, 0, 10, 0);
  expect_value((uint64_t)apf_model_level(0), 1, "between thresholds, no pollution, stays");
  run_epoch(40, 40, 0, 10, 2);
  expect_value((uint64_t)apf_model_level(0), 1, "polluting but accurate stays");
  run_epoch(32, 0, 0, 0, 0);
  expect_value((uint64_t)apf_model_level(0), 0, "issue in the boundary cycle counts");
  idle(10);
  expect_read(0x318, 12, "epochs ended");
}

// New levels apply from the 16th access of the next epoch
static void test_generation(void) {
  start(1);
  filler_index = 0;
  expect_value((uint64_t)write_cycle(0x020, 1024), 0, "epoch 1024");
  run_epoch(40, 0, 0, 0, 0);
  expect_value((uint64_t)apf_model_level(0), 1, "generation: level 1 computed");
  int before = apf_model_outstanding_candidates();
  for (int i = 0; i < 12; i++) {
    filler(0);
    end_cycle();
  }
  access_at(0xA000, 0x7000000, 0);
  access_at(0xA000, 0x7000080, 0);
  access_at(0xA000, 0x7000100, 0);
  expect_value((uint64_t)(apf_model_outstanding_candidates() - before), 4, "15th access uses level 2");
  access_at(0xB000, 0x7100000, 0);
  access_at(0xB000, 0x7100080, 0);
  access_at(0xB000, 0x7100100, 0);
  expect_value((uint64_t)(apf_model_outstanding_candidates() - before), 6, "18th access uses level 1");
}

static void test_level0_sampling(void) {
  start(1);
  filler_index = 0;
  expect_value((uint64_t)write_cycle(0x020, 1024), 0, "epoch 1024");
  run_epoch(40, 0, 0, 0, 0);
  run_epoch(40, 0, 0, 0, 0);
  expect_value((uint64_t)apf_model_level(0), 0, "sampling: level 0");
  for (int i = 0; i < 16; i++) {
    filler(0);
    end_cycle();
  }
  int before = apf_model_outstanding_candidates();
  for (uint64_t t = 0; t < 17; t++) {
    uint64_t pc = 0xC000 + 0x400 * t;
    uint64_t page = 0x9000000 + 0x1000 * t;
    access_at(pc, page, 0);
    access_at(pc, page + 0x80, 0);
    access_at(pc, page + 0x100, 0);
    char name[64];
    snprintf(name, sizeof name, "level-0 sampling after trigger %d", (int)t + 1);
    expect_value((uint64_t)(apf_model_outstanding_candidates() - before), t == 16 ? 2 : 1, name);
  }
}

// LEVEL RULES
#define CTRL_STRIDE_STATIC_ONLY 0xEF3u

static int stride_level(void) { return apf_model_level(0); }

// Accurate epochs at level 0 until the stride engine climbs, counted with the climb
static int epochs_to_climb(void) {
  int epochs = 0;
  do {
    run_epoch(40, 40, 0, 0, 0);
    epochs++;
  } while (stride_level() == 0 && epochs < 100);
  return epochs;
}

static void start_levels(void) {
  start(0);
  filler_index = 0;
  write_cycle(0x020, 1024);
}

static void test_level_decay(void) {
  uint32_t data;
  start_levels();
  run_epoch(0, 0, 0, 0, 0);
  expect_value((uint64_t)stride_level(), 1, "decay: unsampled 2 falls to 1");
  for (int i = 0; i < 3; i++) run_epoch(0, 0, 0, 0, 0);
  expect_value((uint64_t)stride_level(), 1, "decay: stops at 1");
  idle(9);
  expect_value((uint64_t)read_status(0x014, &data), 0, "decay: LEVELS read");
  expect_value(data, 0x1111, "decay: every engine stops at 1");

  // A decay is a fall, and unsampled ends keep the hold
  run_epoch(40, 0, 40, 0, 0);
  expect_value((uint64_t)stride_level(), 1, "decay: first sampled end after the decay holds");
  run_epoch(40, 0, 40, 0, 0);
  run_epoch(40, 0, 40, 0, 0);
  expect_value((uint64_t)stride_level(), 3, "decay: accurate and late climbs to 3");
  run_epoch(0, 0, 0, 0, 0);
  expect_value((uint64_t)stride_level(), 2, "decay: 3 falls to 2");
  run_epoch(40, 0, 40, 0, 0);
  expect_value((uint64_t)stride_level(), 2, "decay: no climb at the sampled end after a decay");
  run_epoch(40, 0, 40, 0, 0);
  expect_value((uint64_t)stride_level(), 3, "decay: climbs one end later");

  // A quiet engine at level 0 rises to 1 once it has waited
  run_epoch(40, 0, 0, 0, 0);
  run_epoch(40, 0, 0, 0, 0);
  run_epoch(40, 0, 0, 0, 0);
  expect_value((uint64_t)stride_level(), 0, "decay: inaccurate falls to 0");
  run_epoch(0, 0, 0, 0, 0);
  expect_value((uint64_t)stride_level(), 0, "decay: quiet at level 0 for one end stays");
  run_epoch(0, 0, 0, 0, 0);
  expect_value((uint64_t)stride_level(), 1, "decay: quiet at level 0 for two ends rises");
  expect_value((uint64_t)m.climb_pending[0], 1, "decay: the quiet rise awaits its judgement");

  // The rise counts as a climb from level 0, so an inaccurate judgement doubles the wait
  run_epoch(40, 0, 0, 0, 0);
  expect_value(m.backoff[0], 1, "decay: F after an undone quiet rise");
  for (int i = 0; i < 3; i++) run_epoch(0, 0, 0, 0, 0);
  expect_value((uint64_t)stride_level(), 0, "decay: quiet for three ends waits for four");
  run_epoch(0, 0, 0, 0, 0);
  expect_value((uint64_t)stride_level(), 1, "decay: quiet for four ends rises");

  // Carried issues are not quiet
  run_epoch(40, 0, 0, 0, 0);
  for (int i = 0; i < 8; i++) run_epoch(i == 0 ? 10 : 0, 0, 0, 0, 0);
  expect_value((uint64_t)stride_level(), 0, "decay: carried issues keep level 0");
}

static void test_level_hold(void) {
  start_levels();
  run_epoch(40, 0, 0, 0, 0);
  expect_value((uint64_t)stride_level(), 1, "hold: inaccurate falls to 1");
  run_epoch(40, 0, 40, 0, 0);
  expect_value((uint64_t)stride_level(), 1, "hold: accurate and late after a fall stays");
  run_epoch(40, 0, 40, 0, 0);
  expect_value((uint64_t)stride_level(), 2, "hold: climbs at the end after");

  // A fall to the mesh ceiling is a fall as well
  mesh_level = 3;
  run_epoch(40, 0, 40, 0, 0);
  mesh_level = 0;
  expect_value((uint64_t)stride_level(), 1, "hold: mesh ceiling 1 brings 2 down");
  run_epoch(40, 0, 40, 0, 0);
  expect_value((uint64_t)stride_level(), 1, "hold: no climb after a ceiling fall");
  run_epoch(40, 0, 40, 0, 0);
  expect_value((uint64_t)stride_level(), 2, "hold: climbs after the ceiling fall");

  // The hold lasts until the next sampled end, carried counts included
  run_epoch(40, 0, 0, 0, 0);
  run_epoch(10, 0, 0, 0, 0);
  expect_value((uint64_t)m.held[0], 1, "hold: kept over an unsampled end");
  run_epoch(40, 0, 40, 0, 0);
  expect_value((uint64_t)stride_level(), 1, "hold: no climb on carried counts");
  expect_value((uint64_t)m.held[0], 0, "hold: ended by the sampled end");
  run_epoch(40, 0, 40, 0, 0);
  expect_value((uint64_t)stride_level(), 2, "hold: climbs after the carried judgement");

  // A static spell keeps the hold
  run_epoch(40, 0, 0, 0, 0);
  expect_value((uint64_t)stride_level(), 1, "hold: falls to 1 before a static spell");
  write_cycle(0x008, CTRL_STRIDE_STATIC_ONLY);
  run_epoch(40, 0, 40, 0, 0);
  write_cycle(0x008, MODEL_CTRL_RESET);
  run_epoch(40, 0, 40, 0, 0);
  expect_value((uint64_t)stride_level(), 1, "hold: kept over a static end");
  run_epoch(40, 0, 40, 0, 0);
  expect_value((uint64_t)stride_level(), 2, "hold: climbs after the static spell");
}

// Waits of 2, 4, 8, 16, 32 and 64 epoch ends, each climb undone at the next end
static void test_level_backoff(void) {
  static const int waits[] = {2, 4, 8, 16, 32, 64, 64};
  start_levels();
  run_epoch(40, 0, 0, 0, 0);
  run_epoch(40, 0, 0, 0, 0);
  expect_value((uint64_t)stride_level(), 0, "backoff: inaccurate falls to 0");
  for (unsigned i = 0; i < sizeof waits / sizeof waits[0]; i++) {
    char name[64];
    snprintf(name, sizeof name, "backoff: climb %u waits", i + 1);
    expect_value((uint64_t)epochs_to_climb(), (uint64_t)waits[i], name);
    run_epoch(40, 0, 0, 0, 0);
    expect_value((uint64_t)stride_level(), 0, "backoff: climb undone");
    snprintf(name, sizeof name, "backoff: F after undo %u", i + 1);
    expect_value(m.backoff[0], i < 5 ? i + 1 : 5, name);
  }

  // A polluting judgement undoes a climb as well, a climb stays pending over an unsampled
  // end, and carried counts decide F
  start_levels();
  run_epoch(40, 0, 0, 0, 0);
  run_epoch(40, 0, 0, 0, 0);
  expect_value((uint64_t)epochs_to_climb(), 2, "backoff: climb before a polluting end");
  run_epoch(40, 25, 0, 10, 3);
  expect_value((uint64_t)stride_level(), 0, "backoff: polluting and not accurate falls");
  expect_value(m.backoff[0], 1, "backoff: a polluting judgement undoes the climb");
  expect_value((uint64_t)epochs_to_climb(), 4, "backoff: climb before an unsampled end");
  run_epoch(10, 0, 0, 0, 0);
  expect_value((uint64_t)m.climb_pending[0], 1, "backoff: climb pending over an unsampled end");
  expect_value(m.backoff[0], 1, "backoff: F unchanged by an unsampled end");
  run_epoch(30, 0, 0, 0, 0);
  expect_value(m.backoff[0], 2, "backoff: carried counts undo the climb");
  expect_value((uint64_t)m.climb_pending[0], 0, "backoff: judged climb no longer pending");
  for (int i = 0; i < 4; i++) {
    expect_value((uint64_t)epochs_to_climb(), 8u << i, "backoff: waits double");
    run_epoch(40, 0, 0, 0, 0);
  }

  // Z saturates at 64, which still meets the longest wait
  for (int i = 0; i < 70; i++) run_epoch(40, 0, 0, 0, 0);
  expect_value(m.level0_run[0], 64, "backoff: Z saturates at 64");
  expect_value((uint64_t)epochs_to_climb(), 1, "backoff: climb after 70 ends at 0");

  // A climb that holds clears F, and the wait is 2 again
  run_epoch(40, 25, 0, 10, 0);
  expect_value((uint64_t)stride_level(), 1, "backoff: climb holds");
  expect_value(m.backoff[0], 0, "backoff: F cleared by a climb that holds");
  run_epoch(40, 0, 0, 0, 0);
  expect_value((uint64_t)epochs_to_climb(), 2, "backoff: wait of 2 after a held climb");
  expect_value(m.level0_run[0], 2, "backoff: Z at the climb");
  run_epoch(40, 25, 0, 10, 0);
  expect_value(m.level0_run[0], 0, "backoff: Z cleared at level 1");

  // A flush and a counter clear keep Z and F, reset clears them
  run_epoch(40, 0, 0, 0, 0);
  expect_value((uint64_t)epochs_to_climb(), 2, "backoff: held climb, wait 2");
  run_epoch(40, 0, 0, 0, 0);
  run_epoch(40, 0, 0, 0, 0);
  write_cycle(0x00C, 0x3);
  expect_value(m.backoff[0], 1, "backoff: flush and clear keep F");
  expect_value(m.level0_run[0], 1, "backoff: flush and clear keep Z");
  start_levels();
  expect_value(m.backoff[0] + m.level0_run[0], 0, "backoff: reset clears Z and F");
}

// A static engine keeps Z and F and is not decayed
static void test_level_static(void) {
  start_levels();
  run_epoch(40, 0, 0, 0, 0);
  run_epoch(40, 0, 0, 0, 0);
  expect_value((uint64_t)epochs_to_climb(), 2, "static: first climb");
  run_epoch(40, 0, 0, 0, 0);
  run_epoch(40, 40, 0, 0, 0);
  run_epoch(40, 40, 0, 0, 0);
  expect_value(m.backoff[0], 1, "static: F before the static spell");
  expect_value(m.level0_run[0], 2, "static: Z before the static spell");
  write_cycle(0x008, CTRL_STRIDE_STATIC_ONLY);
  for (int i = 0; i < 3; i++) run_epoch(40, 40, 0, 0, 0);
  run_epoch(0, 0, 0, 0, 0);
  expect_value((uint64_t)stride_level(), 0, "static: level kept");
  expect_value(m.backoff[0], 1, "static: F kept");
  expect_value(m.level0_run[0], 2, "static: Z kept");
  write_cycle(0x008, MODEL_CTRL_RESET);
  expect_value((uint64_t)epochs_to_climb(), 2, "static: the wait of 4 goes on from Z = 2");

  // No decay while static, from the reset level
  start_levels();
  write_cycle(0x008, CTRL_STRIDE_STATIC_ONLY);
  for (int i = 0; i < 3; i++) run_epoch(0, 0, 0, 0, 0);
  expect_value((uint64_t)stride_level(), 2, "static: no decay");
  expect_value(m.level0_run[0] + m.backoff[0], 0, "static: Z and F untouched");
  expect_value((uint64_t)apf_model_level(1), 1, "static: adaptive stream engine decays");
}

// STREAM ENGINE
#define STREAM_ONLY 0x323u  // stride disabled, stream adaptive
#define REGION_LINE 0x100000ull
#define PAGE_LINE 0x200000ull

static int outstanding(void) { return apf_model_outstanding_candidates(); }

static void start_stream(void) {
  start(1);
  write_cycle(0x008, STREAM_ONLY);
}

static void start_both(int exact) {
  start(exact);
  write_cycle(0x008, STRIDE_AND_STREAM);
}

static void miss_with_pc(uint64_t pc, uint64_t line, int large_page) {
  apf_model_train(0, pc, line << 6, 1, large_page);
  end_cycle();
}

static void miss_line(uint64_t line, int large_page) { miss_with_pc(0x8000, line, large_page); }

// Lines first, first + step, ... count of them, one a cycle
static void miss_run(uint64_t first, int64_t step, int count, int large_page) {
  for (int i = 0; i < count; i++) miss_line(first + (uint64_t)(step * i), large_page);
}

static int issue_from(uint64_t line, int source, int conf) {
  int error = apf_model_issue(line, 0, source, conf);
  end_cycle();
  return error;
}

// Issues first, first + step, ... and returns how many were refused
static int issue_run(uint64_t first, int64_t step, int count, int source, int conf) {
  int errors = 0;
  for (int i = 0; i < count; i++) errors += issue_from(first + (uint64_t)(step * i), source, conf) != 0;
  return errors;
}

static void test_stream_ascending(void) {
  uint64_t b = REGION_LINE + 40;
  start_stream();
  miss_run(b, 1, 3, 1);
  expect_value((uint64_t)outstanding(), 0, "stream: third access still in the intake FIFO");
  idle(3);
  expect_value((uint64_t)outstanding(), 4, "stream: third access triggers four cycles after it");
  end_cycle();
  expect(issue_from(b + 4, 1, 2) != 0, "stream: out of order issue is caught");
  expect(issue_from(b + 3, 1, 2) == 0, "stream: first candidate");
  expect_value((uint64_t)issue_run(b + 5, 1, 2, 1, 2), 0, "stream: rest of the first burst");

  miss_line(b + 3, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 4, "stream: fourth access proposes four more");
  expect(issue_from(b + 7, 1, 2) != 0, "stream: confidence is the confirmation count");

  start_stream();
  miss_run(b, 1, 4, 1);
  idle(4);
  expect_value((uint64_t)issue_run(b + 3, 1, 8, 1, 0), 8, "stream: conf 0 refused");

  start_stream();
  miss_run(b, 1, 4, 1);
  idle(4);
  expect_value((uint64_t)issue_run(b + 3, 1, 4, 1, 2), 0, "stream: first burst conf 2");
  expect_value((uint64_t)issue_run(b + 7, 1, 4, 1, 3), 0, "stream: second burst conf 3");
  miss_run(b + 4, 1, 4, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 13, "stream: bursts shrink as the head reaches distance 16");
  expect_value((uint64_t)issue_run(b + 11, 1, 13, 1, 3), 0, "stream: lines up to last + 16");
  miss_line(b + 8, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 1, "stream: steady state, one line an access");
  expect_value((uint64_t)issue_run(b + 24, 1, 1, 1, 3), 0, "stream: steady state line");

  // No issue in the trigger cycle
  start_stream();
  miss_run(b, 1, 3, 1);
  idle(3);
  expect(issue_from(b + 3, 1, 2) != 0, "stream: no issue in the trigger cycle");

  // Three confirmations
  start_stream();
  write_cycle(0x034, 0x308);
  miss_run(b, 1, 3, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 0, "stream: C = 3 waits for a fourth access");
  miss_line(b + 3, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 4, "stream: C = 3 triggers on the fourth");
  expect_value((uint64_t)issue_run(b + 4, 1, 4, 1, 3), 0, "stream: C = 3 burst");
}

static void test_stream_descending(void) {
  uint64_t d = REGION_LINE + 5000;
  start_stream();
  miss_run(d, -1, 3, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 4, "descending: third access triggers");
  expect_value((uint64_t)issue_run(d - 3, -1, 4, 1, 2), 0, "descending: first burst");
  miss_line(d - 3, 1);
  idle(4);
  expect_value((uint64_t)issue_run(d - 7, -1, 4, 1, 3), 0, "descending: second burst");
  miss_line(d + 1, 1);
  miss_line(d - 2, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 0, "descending: accesses behind last change nothing");

  // Region start and end of a 4 KiB page
  start_stream();
  miss_run(PAGE_LINE + 5, -1, 3, 0);
  idle(4);
  expect_value((uint64_t)outstanding(), 3, "descending: burst stops at the page start");
  expect_value((uint64_t)issue_run(PAGE_LINE + 2, -1, 3, 1, 2), 0, "descending: lines 2, 1, 0");
  miss_run(PAGE_LINE + 2, -1, 2, 0);
  idle(4);
  expect_value((uint64_t)outstanding(), 0, "descending: no room at the page start");
  miss_run(PAGE_LINE + 64 + 58, 1, 3, 0);
  idle(4);
  expect_value((uint64_t)outstanding(), 3, "ascending: burst stops at the page end");
  expect_value((uint64_t)issue_run(PAGE_LINE + 64 + 61, 1, 3, 1, 2), 0, "ascending: lines 61 to 63");
}

static void test_stream_window(void) {
  uint64_t x = REGION_LINE + 100;
  start_stream();
  miss_run(x, 8, 3, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 4, "window: step W matches");
  expect_value((uint64_t)issue_run(x + 17, 1, 4, 1, 2), 0, "window: burst after the head");
  miss_run(x + 1000, 9, 3, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 0, "window: step W + 1 allocates every time");
  write_cycle(0x034, 0x209);
  miss_run(x + 2000, 9, 3, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 4, "window: step 9 matches a window of 9");
  expect_value((uint64_t)issue_run(x + 2019, 1, 4, 1, 2), 0, "window: window 9 burst");

  // Lowest-numbered of two matching trackers
  start_stream();
  miss_line(x, 1);
  miss_line(x + 16, 1);
  miss_line(x + 8, 1);
  miss_line(x + 9, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 4, "window: tracker 0 takes the access both match");
  expect_value((uint64_t)issue_run(x + 10, 1, 4, 1, 2), 0, "window: tracker 0 burst");
}

static void test_stream_trackers(void) {
  start_stream();
  for (uint64_t i = 0; i < 32; i++) miss_line(PAGE_LINE + 64 * i + 10, 0);
  miss_line(PAGE_LINE + 11, 0);
  miss_line(PAGE_LINE + 64 * 32 + 10, 0);
  miss_line(PAGE_LINE + 64 + 11, 0);
  miss_line(PAGE_LINE + 64 + 12, 0);
  idle(4);
  expect_value((uint64_t)outstanding(), 0, "trackers: replaced tracker 1 trains again");
  miss_line(PAGE_LINE + 12, 0);
  idle(4);
  expect_value((uint64_t)outstanding(), 4, "trackers: touched tracker 0 survived");
  miss_line(PAGE_LINE + 64 * 31 + 11, 0);
  miss_line(PAGE_LINE + 64 * 31 + 12, 0);
  idle(4);
  expect_value((uint64_t)outstanding(), 8, "trackers: newest tracker 31 survived");
  miss_line(PAGE_LINE + 128 + 11, 0);
  miss_line(PAGE_LINE + 128 + 12, 0);
  idle(4);
  expect_value((uint64_t)outstanding(), 8, "trackers: tracker 2 went to the second new stream");
  miss_line(PAGE_LINE + 64 + 13, 0);
  idle(4);
  expect_value((uint64_t)outstanding(), 12, "trackers: second new stream confirms");
  expect_value((uint64_t)issue_run(PAGE_LINE + 13, 1, 4, 1, 2), 0, "trackers: tracker 0 burst");
  expect_value((uint64_t)issue_run(PAGE_LINE + 64 * 31 + 13, 1, 4, 1, 2), 0, "trackers: tracker 31 burst");
  expect_value((uint64_t)issue_run(PAGE_LINE + 64 + 14, 1, 4, 1, 2), 0, "trackers: new stream burst");
}

static void test_stream_distance(void) {
  uint64_t x = REGION_LINE + 300;
  start_stream();
  write_cycle(0x12C, 0x10840);
  miss_run(x, 1, 3, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 8, "distance 64: degree 8");
  miss_line(x + 3, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 16, "distance 64: second burst");
  miss_line(x + 15, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 24, "distance 64: active span matches past the window");
  miss_line(x + 40, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 24, "distance 64: beyond the head allocates");
  miss_line(x + 16, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 32, "distance 64: head runs on");
  expect_value((uint64_t)issue_run(x + 3, 1, 8, 1, 2), 0, "distance 64: first burst");
  expect_value((uint64_t)issue_run(x + 11, 1, 24, 1, 3), 0, "distance 64: later bursts");

  // Static row, distance 1 and degree 1
  start_stream();
  write_cycle(0x008, 0x123);
  write_cycle(0x120, 0x10101);
  miss_run(x, 1, 3, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 1, "distance 1: one line");
  expect_value((uint64_t)issue_run(x + 3, 1, 1, 1, 2), 0, "distance 1: next line");
  miss_line(x + 3, 1);
  idle(4);
  expect_value((uint64_t)issue_run(x + 4, 1, 1, 1, 3), 0, "distance 1: one line an access");
  miss_line(x + 5, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 1, "distance 1: head follows a skipping demand");
  expect_value((uint64_t)issue_run(x + 6, 1, 1, 1, 3), 0, "distance 1: line after the demand");
}

static void test_stream_interleaved(void) {
  uint64_t a = REGION_LINE + 100;
  uint64_t b = REGION_LINE + 1000;
  for (int order = 0; order < 2; order++) {
    start_stream();
    for (uint64_t i = 0; i < 3; i++) {
      miss_line(a + i, 1);
      miss_line(b + i, 1);
    }
    idle(4);
    expect_value((uint64_t)outstanding(), 8, "interleaved: two trackers in one region");
    if (order == 0) {
      expect_value((uint64_t)issue_run(a + 3, 1, 4, 1, 2), 0, "interleaved: first stream");
      expect_value((uint64_t)issue_run(b + 3, 1, 4, 1, 2), 0, "interleaved: second stream");
    } else {
      expect(issue_from(b + 3, 1, 2) != 0, "interleaved: one engine issues in its own order");
    }
  }

  // Demand passing the head
  start_stream();
  miss_run(a, 1, 3, 1);
  idle(4);
  expect_value((uint64_t)issue_run(a + 3, 1, 4, 1, 2), 0, "passing: first burst");
  miss_line(a + 9, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 4, "passing: head moves to the demand");
  expect_value((uint64_t)issue_run(a + 10, 1, 4, 1, 3), 0, "passing: burst after the demand");
}

static void test_stream_page_size(void) {
  uint64_t x = REGION_LINE + 10;
  start_stream();
  miss_run(x, 1, 3, 1);
  idle(4);
  expect_value((uint64_t)issue_run(x + 3, 1, 4, 1, 2), 0, "page size: 2 MiB burst");
  miss_run(x + 4, 1, 2, 0);
  idle(4);
  expect_value((uint64_t)outstanding(), 0, "page size: 4 KiB accesses leave the 2 MiB tracker");
  miss_line(x + 7, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 4, "page size: 2 MiB tracker kept its last line");
  expect_value((uint64_t)issue_run(x + 8, 1, 4, 1, 3), 0, "page size: burst from the demand");
  miss_line(x + 6, 0);
  idle(4);
  expect_value((uint64_t)outstanding(), 1, "page size: 4 KiB tracker of its own");
  expect_value((uint64_t)issue_run(x + 7, 1, 1, 1, 2), 0, "page size: 4 KiB line not yet issued");

  // Region mode 4 KiB makes a large page access a 4 KiB one
  start_stream();
  write_cycle(0x008, STREAM_ONLY & ~0x2u);
  miss_run(PAGE_LINE + 60, 1, 3, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 1, "page size: 4 KiB region mode");
}

// Two misses a cycle fill the FIFO after seven cycles, and then every lane 1
// access is dropped. Lane 1 carries a stream that is lost, lane 0 one that is not.
static void test_stream_intake(void) {
  uint64_t lost = REGION_LINE + 3000;
  uint64_t kept = REGION_LINE + 6000;
  start_stream();
  for (uint64_t p = 0; p < 12; p++) {
    uint64_t lane0 = p >= 9 ? kept + p - 9 : PAGE_LINE + 64 * p;
    uint64_t lane1 = p >= 7 && p <= 9 ? lost + p - 7 : PAGE_LINE + 64 * p + 32;
    apf_model_train(0, 0x8000, lane0 << 6, 1, 1);
    apf_model_train(1, 0x8000, lane1 << 6, 2, 1);
    end_cycle();
  }
  idle(12);
  expect_read(0x250, 5, "intake: five lane 1 drops");
  expect_read(0x210, 0, "intake: stride never drops");
  expect_value((uint64_t)outstanding(), 4, "intake: only the lane 0 stream triggers");
  expect_value((uint64_t)issue_run(kept + 3, 1, 4, 1, 2), 0, "intake: lane 0 stream burst");

  for (uint64_t p = 0; p < 12; p++) {
    apf_model_train(0, 0x8000, (PAGE_LINE + 0x10000 + 64 * p) << 6, 1, 1);
    apf_model_train(1, 0x8000, (PAGE_LINE + 0x20000 + 64 * p) << 6, 0, 1);
    end_cycle();
  }
  expect_read(0x250, 5, "intake: hits do not enter the FIFO");

  for (uint64_t p = 0; p < 8; p++) {
    apf_model_train(0, 0x8000, (PAGE_LINE + 0x30000 + 64 * p) << 6, 1, 1);
    apf_model_train(1, 0x8000, (PAGE_LINE + 0x40000 + 64 * p) << 6, 1, 1);
    end_cycle();
  }
  expect_read(0x250, 6, "intake: drops start again in the eighth cycle");
}

// A write in the cycle before the pop applies, one in the pop cycle does not
static void test_stream_settings(void) {
  uint64_t x = REGION_LINE + 700;
  start_stream();
  miss_run(x, 1, 3, 1);
  idle(2);
  write_cycle(0x12C, 0x10101);
  idle(2);
  expect_value((uint64_t)outstanding(), 1, "settings: write in p + 3 applies at the pop in p + 4");

  start_stream();
  miss_run(x, 1, 3, 1);
  idle(3);
  write_cycle(0x12C, 0x10101);
  idle(1);
  expect_value((uint64_t)outstanding(), 4, "settings: write in the pop cycle p + 4 does not");

  start_stream();
  miss_run(x, 1, 2, 1);
  write_cycle(0x008, 0x303);
  miss_line(x + 2, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 0, "settings: disabled stream does not train");
}

// S takes lines a, a + 2, a + 4 and triggers on a + 4, which is covered and
// never reaches the stream. T takes a + 1 and a + 3 and never matches, so
// the stream sees a to a + 3.
static void test_stream_with_stride(void) {
  uint64_t a = REGION_LINE + 200;
  start_both(1);
  for (uint64_t i = 0; i < 5; i++) miss_with_pc(i % 2 ? 0x8100 : 0x8000, a + i, 1);
  expect_value((uint64_t)outstanding(), 4, "both engines: stride proposes a + 6 to a + 12 first");
  idle(3);
  expect_value((uint64_t)outstanding(), 12, "both engines: stream proposes a + 3 to a + 10, not a + 11");
  expect(issue_from(a + 3, 1, 2) == 0, "both engines: line from the stream");
  expect(issue_from(a + 5, 1, 2) != 0, "both engines: one engine issues in its own order");
  expect(issue_from(a + 4, 1, 2) == 0, "both engines: stream line");
  expect(issue_from(a + 6, 0, 1) == 0, "both engines: shared line with the stride's conf");
  expect(issue_from(a + 7, 1, 3) == 0, "both engines: second stream burst");
  expect(issue_from(a + 8, 1, 3) == 0, "both engines: shared line with the stream's conf");
  expect(issue_from(a + 10, 1, 1) != 0, "both engines: source and conf of one proposer");
  expect(issue_from(a + 9, 1, 3) == 0, "both engines: last stream line");
  expect(issue_from(a + 12, 0, 1) == 0, "both engines: last stride line");
  expect_value((uint64_t)outstanding(), 0, "both engines: each shared line issues once");
  expect(issue_from(a + 6, 1, 2) != 0, "both engines: shared line not issued twice");

  // Free interleaving between the engines
  uint64_t x = REGION_LINE + 3000;
  uint64_t y = REGION_LINE + 6000;
  start_both(1);
  for (uint64_t i = 0; i < 3; i++) access_at(0x1000, (x + 2 * i) << 6, 1);
  for (uint64_t i = 0; i < 3; i++) miss_with_pc(0x9000 + 0x100 * i, y + i, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 8, "interleaving: two engines, four lines each");
  static const int order[] = {0, 1, 1, 0, 0, 1, 1, 0};
  uint64_t next[2] = {x + 6, y + 3};
  int errors = 0;
  for (int i = 0; i < 8; i++) {
    int source = order[i];
    errors += issue_from(next[source], source, source + 1) != 0;
    next[source] += source ? 1 : 2;
  }
  expect_value((uint64_t)errors, 0, "interleaving: free between engines");
  expect_value((uint64_t)outstanding(), 0, "interleaving: drained");

  // The stream's line already issued by the stride is dropped as recent
  for (int exact = 1; exact >= 0; exact--) {
    start_both(exact);
    for (uint64_t i = 0; i < 5; i++) miss_with_pc(i % 2 ? 0x8100 : 0x8000, a + i, 1);
    expect(issue_from(a + 6, 0, 1) == 0, "recent: stride line before the stream proposes it");
    idle(2);
    expect_value((uint64_t)outstanding(), (uint64_t)(exact ? 10 : 0), "recent: stream skips the issued line");
    static const uint64_t lines[] = {3, 4, 5, 7, 8, 9, 10, 12};
    for (int i = 0; i < 8; i++)
      expect(issue_from(a + lines[i], lines[i] == 12 ? 0 : 1, lines[i] == 12 ? 1 : lines[i] <= 5 ? 2 : 3) == 0,
             "recent: remaining lines");
    fill_cycle(a + 6);
    for (int i = 0; i < 8; i++) fill_cycle(a + lines[i]);
    expect_value((uint64_t)outstanding(), 0, "recent: drained");
    idle(100);
    expect_read(0x010, SWEEP_BIT, "recent: dropped line explained");
  }
}

// Both engines at level 0 sample with their own counters
static void run_epoch_both(int issues) {
  for (int cycle = 0; cycle < 1024; cycle++) {
    filler(0);
    if (cycle < issues) apf_model_issue(0x3000000 + filler_index, 0, cycle & 1, 1);
    end_cycle();
  }
}

static void test_stream_sampling(void) {
  start_both(1);
  filler_index = 0;
  write_cycle(0x020, 1024);
  run_epoch_both(80);
  run_epoch_both(80);
  expect_value((uint64_t)apf_model_level(0), 0, "sampling: stride at level 0");
  expect_value((uint64_t)apf_model_level(1), 0, "sampling: stream at level 0");
  for (int i = 0; i < 16; i++) {
    filler(0);
    end_cycle();
  }
  int before = outstanding();
  for (uint64_t t = 0; t < 17; t++) {
    uint64_t pc = 0xC000 + 0x400 * t;
    uint64_t page = 0x9000000 + 0x1000 * t;
    access_at(pc, page, 0);
    access_at(pc, page + 0x80, 0);
    access_at(pc, page + 0x100, 0);
    for (uint64_t i = 0; i < 3; i++) miss_with_pc(0xE000 + 0x400 * t + 0x40 * i, (0xA000000 >> 6) + 64 * t + i, 0);
    idle(4);
    char name[64];
    snprintf(name, sizeof name, "sampling: both engines after trigger pair %d", (int)t + 1);
    expect_value((uint64_t)(outstanding() - before), t == 16 ? 4 : 2, name);
  }
}

// ENGINES AFTER THE TABLE SWEEP
// Idle cycles after a trigger's own cycle until its candidates can issue: an
// access of cycle p leaves in p + 4, spatial candidates are due in p + 10 and
// correlation candidates in p + 7 or p + 8
#define SPATIAL_WAIT 10
#define CORR_WAIT 8

#define SPATIAL_ONLY 0xF43u
#define SPATIAL_OFF 0xF03u
#define CORR_ONLY 0xF83u
#define SPATIAL_R1 0x300000ull
#define SPATIAL_R2 0x310000ull
#define SPATIAL_R3 0x320000ull
#define SPATIAL_R4 0x330000ull
#define SPATIAL_FILL 0x400000ull
#define PC_P 0x4A8Cull
#define PC_Q 0x7130ull

static void start_after_sweep(uint32_t ctrl, int exact) {
  start(exact);
  write_cycle(0x008, ctrl);
  idle(SWEEP_DONE_CYCLES);
}

static void touch(uint64_t pc, uint64_t line, int kind) {
  apf_model_train(0, pc, line << 6, kind, 0);
  end_cycle();
}

static uint64_t spatial_line(uint64_t region, int offset) { return region + (uint64_t)offset; }

// Footprint {5, 9, 3, 6, 20, 1, 30} of PC P with trigger offset 5
static void spatial_learn(void) {
  static const int offsets[] = {5, 9, 3, 6, 20, 1, 30};
  for (int i = 0; i < 7; i++) touch(PC_P, spatial_line(SPATIAL_R1, offsets[i]), 1);
}

static void spatial_fillers(int count) {
  for (int i = 0; i < count; i++) touch(PC_Q, SPATIAL_FILL + 32 * (uint64_t)i, 0);
}

// A first generation of R1 ended by 64 fillers, then R1 again, which reads that
// pattern as its prior. Touching 63 fillers in between leaves the 64th as the
// LRU entry for R1 to replace, so the table then holds R1 and the first 63
// fillers, and spatial_fillers(n) ends R1 as it would from an empty table.
static void spatial_relearn(void) {
  spatial_learn();
  spatial_fillers(64);
  spatial_fillers(63);
  spatial_learn();
}

// Distance 16 and 4 x 4 candidates: 6, 3, 9, 1, 20 in distance order, the
// higher offset first on a tie, and 30 beyond the distance
static void expect_replay(uint64_t region, const char *name) {
  static const int order[] = {6, 3, 9, 1, 20};
  char text[96];
  snprintf(text, sizeof text, "%s: five candidates", name);
  expect_value((uint64_t)outstanding(), 5, text);
  int errors = 0;
  for (int i = 0; i < 5; i++) errors += issue_from(spatial_line(region, order[i]), 2, 2) != 0;
  snprintf(text, sizeof text, "%s: nearest first, higher offset on a tie", name);
  expect_value((uint64_t)errors, 0, text);
}

// The generation of R1 ends when its entry is replaced. With 63 fillers the
// trigger in R2 replaces it itself, with 64 the last filler does so in the
// cycle before, and a gap lets the buffer drain into the SRAM.
static void test_spatial_replay(void) {
  static const struct {
    int fillers;
    int gap;
    const char *name;
  } cases[] = {
      {63, 0, "spatial: read sees its own replacement's write"},
      {64, 0, "spatial: write and read of one index in consecutive cycles"},
      {64, 20, "spatial: read from the SRAM after the buffer drained"},
  };
  for (int c = 0; c < 3; c++) {
    start_after_sweep(SPATIAL_ONLY, 1);
    spatial_relearn();
    spatial_fillers(cases[c].fillers);
    idle(cases[c].gap);
    expect_value((uint64_t)outstanding(), 0, "spatial: no trigger while learning");
    touch(PC_P, spatial_line(SPATIAL_R2, 5), 0);
    idle(SPATIAL_WAIT);
    expect_replay(SPATIAL_R2, cases[c].name);
  }

  // Order is checked
  start_after_sweep(SPATIAL_ONLY, 1);
  spatial_relearn();
  spatial_fillers(64);
  touch(PC_P, spatial_line(SPATIAL_R2, 5), 0);
  idle(SPATIAL_WAIT);
  expect(issue_from(spatial_line(SPATIAL_R2, 6), 2, 2) == 0, "spatial: nearest line first");
  expect(issue_from(spatial_line(SPATIAL_R2, 9), 2, 2) != 0, "spatial: offset 9 before 3 is caught");

  // Another PC, or the same PC at another offset, finds no pattern
  start_after_sweep(SPATIAL_ONLY, 1);
  spatial_relearn();
  spatial_fillers(64);
  touch(PC_Q + 0x100, spatial_line(SPATIAL_R2, 5), 0);
  touch(PC_P, spatial_line(SPATIAL_R2 + 32, 6), 0);
  idle(SPATIAL_WAIT);
  expect_value((uint64_t)outstanding(), 0, "spatial: pattern index of PC and trigger offset");

  // Distance 2 and degree 1 leave 6 and 3
  start_after_sweep(SPATIAL_ONLY, 1);
  write_cycle(0x14C, 0x10102);
  spatial_relearn();
  spatial_fillers(64);
  touch(PC_P, spatial_line(SPATIAL_R2, 5), 0);
  idle(SPATIAL_WAIT);
  expect_value((uint64_t)outstanding(), 2, "spatial: distance 2 keeps two lines");
  expect(issue_from(spatial_line(SPATIAL_R2, 6), 2, 2) == 0, "spatial: distance 2 first line");
  expect(issue_from(spatial_line(SPATIAL_R2, 3), 2, 2) == 0, "spatial: distance 2 second line");
}

// CONFIRMED PATTERNS
// PC_P ^ 0x100 differs from P in h[6], and PC_P ^ 0x2000 in h[11] only, with
// the same index as P at one trigger offset
#define PC_P_TAG6 (PC_P ^ 0x100ull)
#define PC_P_BIT11 (PC_P ^ 0x2000ull)

// One generation with trigger offset 5, ended by 64 fillers
static void spatial_generation(uint64_t pc, uint64_t region, int first, int second) {
  touch(pc, spatial_line(region, 5), 1);
  touch(pc, spatial_line(region, first), 1);
  if (second >= 0) touch(pc, spatial_line(region, second), 1);
  spatial_fillers(64);
}

static int spatial_trigger_count(uint64_t pc, uint64_t region) {
  touch(pc, spatial_line(region, 5), 0);
  idle(SPATIAL_WAIT);
  return outstanding();
}

static void test_spatial_confirm(void) {
  // The first generation is stored but not replayed, and R2 reads it as prior
  start_after_sweep(SPATIAL_ONLY, 1);
  spatial_generation(PC_P, SPATIAL_R1, 9, 20);
  expect_value((uint64_t)spatial_trigger_count(PC_P, SPATIAL_R2), 0, "confirm: first generation not replayed");
  touch(PC_P, spatial_line(SPATIAL_R2, 9), 1);
  spatial_fillers(64);
  expect_value((uint64_t)spatial_trigger_count(PC_P, SPATIAL_R4), 1, "confirm: second footprint replayed");
  expect(issue_from(spatial_line(SPATIAL_R4, 9), 2, 2) == 0, "confirm: shared line 9 replayed");

  // A second generation that shares line 9 confirms, and the third trigger
  // replays the second footprint
  start_after_sweep(SPATIAL_ONLY, 1);
  spatial_generation(PC_P, SPATIAL_R1, 9, -1);
  spatial_generation(PC_P, SPATIAL_R3, 20, 9);
  expect_value((uint64_t)spatial_trigger_count(PC_P, SPATIAL_R2), 2, "confirm: third trigger replays");
  expect(issue_from(spatial_line(SPATIAL_R2, 9), 2, 2) == 0, "confirm: shared line first");
  expect(issue_from(spatial_line(SPATIAL_R2, 20), 2, 2) == 0, "confirm: line of the second footprint only");

  // A replay that the next generation does not follow loses the confirmation
  spatial_fillers(64);
  expect_value((uint64_t)spatial_trigger_count(PC_P, SPATIAL_R4), 0, "confirm: unfollowed replay unconfirms");

  // Sharing only the trigger offset stays unconfirmed
  start_after_sweep(SPATIAL_ONLY, 1);
  spatial_generation(PC_P, SPATIAL_R1, 9, -1);
  spatial_generation(PC_P, SPATIAL_R3, 20, -1);
  expect_value((uint64_t)spatial_trigger_count(PC_P, SPATIAL_R2), 0, "confirm: trigger line alone does not confirm");

  // A tag mismatch in h[6] gives no prior, while h[11] is not part of the tag
  start_after_sweep(SPATIAL_ONLY, 1);
  spatial_generation(PC_P, SPATIAL_R1, 9, -1);
  spatial_generation(PC_P_TAG6, SPATIAL_R3, 9, -1);
  expect_value((uint64_t)spatial_trigger_count(PC_P_TAG6, SPATIAL_R2), 0, "confirm: tag mismatch gives no prior");
  start_after_sweep(SPATIAL_ONLY, 1);
  spatial_generation(PC_P, SPATIAL_R1, 9, -1);
  spatial_generation(PC_P_BIT11, SPATIAL_R3, 9, -1);
  expect_value((uint64_t)spatial_trigger_count(PC_P_BIT11, SPATIAL_R2), 1, "confirm: tag is h[10:6]");

  // The sweep clears the confirmed entry, so one more generation has no prior
  start_after_sweep(SPATIAL_ONLY, 1);
  spatial_generation(PC_P, SPATIAL_R1, 9, -1);
  spatial_generation(PC_P, SPATIAL_R3, 9, -1);
  idle(20);
  write_cycle(0x00C, 0x1);
  idle(SWEEP_DONE_CYCLES);
  spatial_generation(PC_P, SPATIAL_R1, 9, -1);
  expect_value((uint64_t)spatial_trigger_count(PC_P, SPATIAL_R2), 0, "confirm: sweep clears confirmed");
}

// R1's write is the oldest of five written in consecutive cycles, each cycle's
// port being taken by the previous allocation's read
static void test_spatial_buffer(void) {
  for (int extra = 4; extra <= 5; extra++) {
    start_after_sweep(SPATIAL_ONLY, 1);
    spatial_relearn();
    spatial_fillers(63 + extra);
    idle(20);
    touch(PC_P, spatial_line(SPATIAL_R2, 5), 0);
    idle(SPATIAL_WAIT);
    if (extra == 4) {
      expect_replay(SPATIAL_R2, "buffer: four writes fit");
      expect_read(0x31C, 0, "buffer: no pattern write drop");
    } else {
      expect_value((uint64_t)outstanding(), 0, "buffer: R1's write was dropped");
      expect_read(0x31C, 1, "buffer: fifth write drops the oldest");
    }
  }

  start_after_sweep(SPATIAL_ONLY, 0);
  spatial_fillers(64 + 8);
  expect_read(0x31C, 4, "buffer: eight writes without a free port drop four");
}

// Two accesses of one region leave together in p + 4, so the trigger of
// p + 1 leaves in p + 5 and its candidates are due in p + 11. Two regions
// leave one a cycle and the candidates are due in p + 12.
static void test_spatial_pairs(void) {
  for (int paired = 0; paired <= 1; paired++) {
    start_after_sweep(SPATIAL_ONLY, 1);
    spatial_relearn();
    spatial_fillers(64);
    idle(20);
    uint64_t p = m.cycle;
    uint64_t second = paired ? SPATIAL_FILL + 32 * 70 + 9 : SPATIAL_FILL + 32 * 71;
    apf_model_train(0, PC_Q, (SPATIAL_FILL + 32 * 70) << 6, 0, 0);
    apf_model_train(1, PC_Q, second << 6, 0, 0);
    end_cycle();
    touch(PC_P, spatial_line(SPATIAL_R2, 5), 0);
    idle_until(p + 11);
    expect_value((uint64_t)outstanding(), paired ? 5 : 0,
                 paired ? "pairs: one region leaves together, trigger due in p + 11"
                        : "pairs: two regions leave one a cycle, nothing in p + 11");
    end_cycle();
    expect_value((uint64_t)outstanding(), 5, "pairs: trigger due in p + 12 at the latest");
  }

  // Accesses of two regions still leave two a cycle while the engine is
  // disabled, so the trigger of p + 1 leaves disabled in p + 5 and is discarded
  for (int disabled = 0; disabled <= 1; disabled++) {
    start_after_sweep(SPATIAL_ONLY, 1);
    spatial_relearn();
    spatial_fillers(64);
    idle(20);
    apf_model_train(0, PC_Q, (SPATIAL_FILL + 32 * 70) << 6, 0, 0);
    apf_model_train(1, PC_Q, (SPATIAL_FILL + 32 * 71) << 6, 0, 0);
    end_cycle();
    apf_model_train(0, PC_Q, (SPATIAL_FILL + 32 * 72) << 6, 0, 0);
    apf_model_train(1, PC_P, spatial_line(SPATIAL_R2, 5) << 6, 0, 0);
    end_cycle();
    if (disabled) write_cycle(0x008, SPATIAL_OFF);
    else end_cycle();
    idle(2);
    if (disabled) write_cycle(0x008, SPATIAL_ONLY);
    idle(10);
    expect_value((uint64_t)outstanding(), disabled ? 0 : 5,
                 disabled ? "pairs: two regions leave together while disabled" : "pairs: enabled trigger replays");
  }

  // During the sweep six accesses of six regions leave in 2044 .. 2046, all dropped
  start(0);
  write_cycle(0x008, SPATIAL_ONLY);
  idle_until(2040);
  for (uint64_t i = 0; i < 3; i++) {
    apf_model_train(0, PC_Q, (SPATIAL_FILL + 64 * i) << 6, 0, 0);
    apf_model_train(1, PC_Q, (SPATIAL_FILL + 64 * i + 32) << 6, 0, 0);
    end_cycle();
  }
  expect_read(0x290, 6, "pairs: two regions leave together during the sweep");
}

// A flush ends the accesses that left in f - 2 and f - 1. Five allocations in
// consecutive cycles, the last leaving in p + 8 and applied in p + 10, drop
// the first write only when the flush acts after p + 10.
static void test_spatial_apply(void) {
  for (int late = 0; late <= 1; late++) {
    start_after_sweep(SPATIAL_ONLY, 0);
    spatial_fillers(64);
    idle(20);
    uint64_t p = m.cycle;
    for (int i = 0; i < 5; i++) touch(PC_Q, SPATIAL_FILL + 32 * (uint64_t)(64 + i), 0);
    idle_until(p + 9 + (uint64_t)late);
    write_cycle(0x00C, 0x1);
    expect_read(0x31C, (uint32_t)late,
                late ? "apply: write of p + 10 dropped before a flush in p + 11"
                     : "apply: flush in p + 10 ends the access that left in p + 8");
  }

  // An access that left before a disable is applied after it, and its
  // candidates may issue or not
  start_after_sweep(SPATIAL_ONLY, 1);
  spatial_relearn();
  spatial_fillers(64);
  idle(20);
  uint64_t p = m.cycle;
  touch(PC_P, spatial_line(SPATIAL_R2, 5), 0);
  idle_until(p + 4);
  write_cycle(0x008, SPATIAL_OFF);
  idle(SPATIAL_WAIT);
  expect_value((uint64_t)outstanding(), 0, "apply: candidates after the disable are optional");
  expect(issue_from(spatial_line(SPATIAL_R2, 6), 2, 2) == 0, "apply: optional candidate may issue");
}

// Epochs of 1,024 hits with 40 useless requests of the engine each bring it
// to level 0, with level-0 shift 1
static void engine_level0(int engine, uint32_t ctrl, uint32_t level0_row) {
  start(0);
  filler_index = 0;
  write_cycle(0x020, 1024);
  write_cycle(0x008, ctrl);
  write_cycle(0x028, 0x04001020);
  write_cycle(0x100 + 0x20 * (uint32_t)engine + 4, level0_row);
  for (int epoch = 0; epoch < 2; epoch++) {
    for (int cycle = 0; cycle < 1024; cycle++) {
      filler(0);
      uint64_t line = 0x3000000 + filler_index;
      if (cycle < 40) apf_model_issue(line, 0, engine, 1);
      if (cycle > 0 && cycle <= 40) apf_model_feedback(0, line - 1, engine, 0, 0);
      end_cycle();
    }
  }
  idle(SWEEP_DONE_CYCLES);
}

// At level 0 with shift 1 the first trigger passes. A second one, leaving in
// c, is ended by a flush in c + 5 without moving the counter, so the third is
// suppressed. A flush in c + 6 loses its burst after the counter moved.
static void test_spatial_due_sampling(void) {
  for (int late = 0; late <= 1; late++) {
    engine_level0(2, SPATIAL_ONLY, 0x10410);
    expect_value((uint64_t)apf_model_level(2), 0, "spatial sampling: level 0");
    for (int trigger = 0; trigger < 3; trigger++) {
      // The pattern of the first learning still holds for the second trigger,
      // and learning again would trigger in R1 itself
      if (trigger != 1) {
        spatial_relearn();
        spatial_fillers(64);
      }
      idle(20);
      uint64_t region = SPATIAL_R2 + 0x1000 * (uint64_t)trigger;
      uint64_t p = m.cycle;
      touch(PC_P, spatial_line(region, 5), 0);
      if (trigger == 1) {
        idle_until(p + 4 + SPATIAL_SAMPLE_CYCLES - 1 + (uint64_t)late);
        write_cycle(0x00C, 0x1);
        idle(SWEEP_DONE_CYCLES);
        continue;
      }
      idle(SPATIAL_WAIT);
      if (trigger == 0) continue;
      int error = issue_from(spatial_line(region, 6), 2, 2);
      expect(late ? error == 0 : error != 0,
             late ? "spatial sampling: a flush in c + 6 comes after the counter moved"
                  : "spatial sampling: a flush in c + 5 ends the trigger before the counter moves");
    }
  }
}

// CORRELATION ENGINE
#define CORR_INVERSE 0x621C2071u  // 0x3BFBA091 * 0x621C2071 = 1 modulo 2^32
#define CORR_TAG_LIMIT (1u << 21)

// Lines 2^32 apart have equal index and tag in both ways, so they are one
// line to the table
static uint64_t corr_alias(uint64_t line) { return line + (1ull << 32); }

// Way 0: the tag is L[31:11], and x ^ (x >> 5) ^ (x >> 10) undoes the fold of
// the 11 low bits once the tag's part of the index is removed
static uint64_t corr_from0(uint64_t line, uint32_t index, uint32_t tag) {
  uint32_t folded = (index ^ (tag & 0x7FFu) ^ (tag >> 11) ^ (tag & 0x1Fu) << 6) & 0x7FFu;
  uint32_t low = (folded ^ folded >> 5 ^ folded >> 10) & 0x7FFu;
  return (line & ~0xFFFFFFFFull) | (uint64_t)(tag << 11 | low);
}

// Way 1: the inverse of the multiplier gives back the line
static uint64_t corr_from1(uint64_t line, uint32_t index, uint32_t tag) {
  uint32_t product = index << 21 | tag;
  return (line & ~0xFFFFFFFFull) | (uint32_t)(product * CORR_INVERSE);
}

// The n-th line (n >= 1) after `line` whose way-0 row is (share0) or is not
// that of `line`, and likewise for way 1, at the rows of this build
static uint64_t corr_partner(uint64_t line, int n, int share0, int share1) {
  for (uint32_t step = 1; step < CORR_TAG_LIMIT; step++) {
    uint64_t other;
    if (share0) other = corr_from0(line, corr_index0(line), (corr_tag0(line) + step) % CORR_TAG_LIMIT);
    else if (share1) other = corr_from1(line, corr_index1(line), (corr_tag1(line) + step) % CORR_TAG_LIMIT);
    else other = line + 0x10001ull * step;
    if ((corr_row0(other) == corr_row0(line)) != share0) continue;
    if ((corr_row1(other) == corr_row1(line)) != share1) continue;
    if (--n == 0) return other;
  }
  model_fail("no line found");
  return line;
}

// A line whose rows are those of none of `lines`
static int corr_apart(uint64_t line, const uint64_t *lines, int count) {
  for (int i = 0; i < count; i++)
    if (corr_row0(line) == corr_row0(lines[i]) || corr_row1(line) == corr_row1(lines[i])) return 0;
  return 1;
}

static uint64_t corr_random(uint64_t *state) {
  *state ^= *state << 13;
  *state ^= *state >> 7;
  *state ^= *state << 17;
  return *state;
}

static void corr_shuffle(uint64_t *lines, int count, uint64_t *state) {
  for (int i = count - 1; i > 0; i--) {
    int j = (int)(corr_random(state) % (uint64_t)(i + 1));
    uint64_t swap = lines[i];
    lines[i] = lines[j];
    lines[j] = swap;
  }
}

static void test_corr_index(void) {
  // Worked examples
  expect_value(corr_index0(0x600123), 0x52B, "corr index: index0 of 0x600123 is 0x123 ^ 0x009 ^ 0x400 ^ 0x001");
  expect_value(corr_tag0(0x600123), 0xC00, "corr index: tag0 of 0x600123 is bits 31:11");
  expect_value(corr_index0(0x20), 0x21, "corr index: index0 of line 0x20 folds bit 5 onto bit 0");
  expect_value(corr_index0(0xFFFFFFFF), 0x400, "corr index: index0 of all ones");
  expect_value(corr_tag0(0xFFFFFFFF), 0x1FFFFF, "corr index: tag0 of all ones");
  expect_value(corr_index1(0x600123), 0x32B, "corr index: index1 of 0x600123 is product bits 31:21");
  expect_value(corr_tag1(0x600123), 0x784D3, "corr index: tag1 of 0x600123 is product bits 20:0");
  expect_value(corr_index1(1), 0x1DF, "corr index: index1 of line 1");
  expect_value(corr_tag1(1), 0x1BA091, "corr index: tag1 of line 1");
  expect_value(CORR_ROWS, FULL_SIZES ? 2048 : 32, "corr index: entries of each way");
  expect_value(corr_row0(0x600123), 0x52B % CORR_ROWS, "corr index: the way-0 row takes the low index bits");
  expect_value(corr_row1(0x600123), 0x32B % CORR_ROWS, "corr index: the way-1 row takes the low index bits");
  expect(corr_index(0x600123) == corr_index1(0x600123) && corr_set(0x600123) == corr_row1(0x600123) &&
             corr_tag(0x600123) == corr_tag1(0x600123),
         "corr index: the multiplicative names are those of way 1");
  expect_value(0x3BFBA091ull * CORR_INVERSE % (1ull << 32), 1, "corr index: the inverse of the multiplier");
  expect_value((1u << 30) - (1u << 26) - (1u << 18) - (1u << 15) + (1u << 13) + (1u << 7) + (1u << 4) + 1u, 0x3BFBA091,
               "corr index: the eight signed digits of the multiplier");

  // The product as the hardware adds it
  uint64_t state = 0x2545F4914F6CDD1Dull;
  int sums = 0;
  for (int i = 0; i < 1000; i++) {
    uint32_t low = (uint32_t)corr_random(&state);
    uint32_t sum = (low << 30) - (low << 26) - (low << 18) - (low << 15) + (low << 13) + (low << 7) + (low << 4) + low;
    sums += (sum >> 21) == corr_index1(low) && (sum & 0x1FFFFF) == corr_tag1(low);
  }
  expect_value((uint64_t)sums, 1000, "corr index: the shifted sum of the digits gives the product");

  // Index and tag give back bits 31:0 in both ways, and bits 45:32 are ignored
  int back = 0;
  for (int i = 0; i < 1000; i++) {
    uint64_t line = corr_random(&state) & LINE_MASK;
    back += corr_from0(line, corr_index0(line), corr_tag0(line)) == line;
    back += corr_from1(line, corr_index1(line), corr_tag1(line)) == line;
    back += corr_index0(corr_alias(line)) == corr_index0(line) && corr_tag0(corr_alias(line)) == corr_tag0(line);
    back += corr_index1(corr_alias(line)) == corr_index1(line) && corr_tag1(corr_alias(line)) == corr_tag1(line);
  }
  expect_value((uint64_t)back, 4000, "corr index: index and tag give back the line in both ways");

  // With the tag fixed, every index is one line, so way 0 is a bijection on bits 10:0
  static uint8_t seen[2048];
  int distinct0 = 0, distinct1 = 0, inverse = 0;
  memset(seen, 0, sizeof seen);
  for (uint32_t low = 0; low < 2048; low++) {
    uint32_t index = corr_index0(0x1234000 | low);
    distinct0 += !seen[index];
    seen[index] = 1;
    inverse += corr_from0(0, index, corr_tag0(0x1234000)) == (0x1234000 | low);
  }
  memset(seen, 0, sizeof seen);
  for (uint32_t k = 0; k < 2048; k++) {
    uint32_t index = corr_index1(corr_from1(0, k, 0x1234));
    distinct1 += !seen[index];
    seen[index] = 1;
  }
  expect(distinct0 == 2048 && inverse == 2048, "corr index: 2,048 consecutive lines of one tag take every way-0 index");
  expect_value((uint64_t)distinct1, 2048, "corr index: products of one tag take every way-1 index");

  // The partners used below
  uint64_t line = 0x600123;
  uint64_t both = corr_partner(line, 1, 1, 1), only0 = corr_partner(line, 1, 1, 0), only1 = corr_partner(line, 1, 0, 1);
  expect(both != line && corr_row0(both) == corr_row0(line) && corr_row1(both) == corr_row1(line) &&
             corr_tag0(both) != corr_tag0(line) && corr_tag1(both) != corr_tag1(line),
         "corr index: a line on both rows of another, with other tags");
  expect(corr_row0(only0) == corr_row0(line) && corr_row1(only0) != corr_row1(line),
         "corr index: a line on the way-0 row only");
  expect(corr_row1(only1) == corr_row1(line) && corr_row0(only1) != corr_row0(line),
         "corr index: a line on the way-1 row only");
}

// TABLE ALONE
// Each access is applied to the table alone at distance 1 and degree 2
static uint64_t corr_step_candidates[2];
static int corr_step_count;

static void corr_step(uint64_t line) { corr_apply(line, 1, 2, corr_step_candidates, &corr_step_count); }

static int corr_proposed(uint64_t line) {
  for (int i = 0; i < corr_step_count; i++)
    if (corr_step_candidates[i] == line) return 1;
  return 0;
}

// Second pass of a list walked twice: the lines whose access proposes the
// next line of the list
static int corr_walk(const uint64_t *lines, int count) {
  corr_clear();
  int kept = 0;
  for (int pass = 0; pass < 2; pass++)
    for (int i = 0; i < count; i++) {
      corr_step(lines[i]);
      if (pass == 1) kept += corr_proposed(lines[(i + 1) % count]);
    }
  return kept;
}

// Lines of 2,048 nodes of `size` bytes from one base, nodes of one line once
static int corr_packed(uint64_t *lines, uint64_t base, int size) {
  int count = 0;
  for (int i = 0; i < 2048; i++) {
    uint64_t line = (base + (uint64_t)i * (uint64_t)size) >> 6;
    if (count == 0 || lines[count - 1] != line) lines[count++] = line;
  }
  return count;
}

static int corr_compare(const void *left, const void *right) {
  uint64_t a = *(const uint64_t *)left, b = *(const uint64_t *)right;
  return a < b ? -1 : a > b;
}

static int corr_distinct(const uint64_t *lines, int count) {
  static uint64_t sorted[2048];
  memcpy(sorted, lines, (size_t)count * sizeof lines[0]);
  qsort(sorted, (size_t)count, sizeof sorted[0], corr_compare);
  for (int i = 1; i < count; i++)
    if (sorted[i] == sorted[i - 1]) return 0;
  return 1;
}

#define CORR_PACKED_BASE 0x8000000ull  // byte address

static void test_corr_list_properties(void) {
  static uint64_t lines[2048];
  uint64_t state = 0x9E3779B97F4A7C15ull;

  // Packed nodes of 16 to 4,096 bytes
  double worst = 2.0;
  int worst_size = 0, missed = 0;
  for (int size = 16; size <= 4096; size += 8) {
    int count = corr_packed(lines, CORR_PACKED_BASE, size);
    double kept = (double)corr_walk(lines, count) / count;
    if (kept < worst) {
      worst = kept;
      worst_size = size;
    }
    if (kept < 0.5) {
      printf("corr packed nodes: %d bytes keep %.1f%%, under 50%%\n", size, 100.0 * kept);
      missed++;
    }
  }
  printf("corr packed nodes: worst %d bytes at %.1f%%, %d of 511 sizes under 50%%\n", worst_size, 100.0 * worst,
         missed);
  expect_value((uint64_t)missed, 0, "corr properties: packed nodes of 16 to 4,096 bytes keep 50% or more");

  // Power-of-two pitches from a start aligned to the run and from 15 random starts
  int aligned_lost = 0, pitch_worst = 2048, pitch_worst_shift = 0;
  for (int shift = 0; shift <= 19; shift++)
    for (int start = 0; start < 16; start++) {
      uint64_t base = start == 0 ? 1ull << (shift + 11) : corr_random(&state) & LINE_MASK;
      for (int k = 0; k < 2048; k++) lines[k] = (base + ((uint64_t)k << shift)) & LINE_MASK;
      int kept = corr_walk(lines, 2048);
      if (start == 0) aligned_lost += 2048 - kept;
      if (kept < pitch_worst) {
        pitch_worst = kept;
        pitch_worst_shift = shift;
      }
    }
  printf("corr pitches 2^0 to 2^19: aligned runs lose %d lines, the worst run keeps %.1f%% (2^%d)\n", aligned_lost,
         100.0 * pitch_worst / 2048, pitch_worst_shift);
  expect_value((uint64_t)aligned_lost, 0,
               "corr properties: aligned runs at a pitch of 2^0 to 2^19 lines keep every line");
  expect(pitch_worst >= 1536, "corr properties: runs at a pitch of 2^0 to 2^19 lines from any start keep 75% or more");

  // Consecutive lines across a power-of-two boundary
  int straddle_worst = 2048, straddle_worst_shift = 0, straddle_lost = 0;
  for (int shift = 11; shift <= 31; shift++) {
    for (int k = 0; k < 2048; k++) lines[k] = (1ull << shift) - 1024 + (uint64_t)k;
    int kept = corr_walk(lines, 2048);
    if (shift < 15 || shift > 20) straddle_lost += 2048 - kept;
    if (kept < straddle_worst) {
      straddle_worst = kept;
      straddle_worst_shift = shift;
    }
  }
  printf("corr straddles of 2^11 to 2^31: the worst run keeps %.1f%% (2^%d)\n", 100.0 * straddle_worst / 2048,
         straddle_worst_shift);
  expect_value((uint64_t)straddle_lost, 0,
               "corr properties: consecutive lines across 2^11 to 2^14 or 2^21 to 2^31 keep every line");
  expect(straddle_worst >= 1536, "corr properties: consecutive lines across 2^15 to 2^20 keep 75% or more");

  // Random lines in 64 MiB
  state = 0x9E3779B97F4A7C15ull;
  static uint8_t taken[1 << 20];
  double random_sum = 0.0, random_worst = 2.0;
  for (int seed = 0; seed < 32; seed++) {
    memset(taken, 0, sizeof taken);
    for (int count = 0; count < 2048;) {
      uint64_t offset = corr_random(&state) & 0xFFFFF;
      if (taken[offset]) continue;
      taken[offset] = 1;
      lines[count++] = 0x100000 + offset;
    }
    double kept = corr_walk(lines, 2048) / 2048.0;
    random_sum += kept;
    if (kept < random_worst) random_worst = kept;
  }
  printf("corr random lines in 64 MiB: mean %.1f%%, worst %.1f%% of 32 lists\n", 100.0 * random_sum / 32,
         100.0 * random_worst);
  expect(random_sum / 32 >= 0.9, "corr properties: random lines in 64 MiB keep a mean of 90% or more");

  // Two-level grids walked in random order, i and j up to 20 and, as a stated limit, up to 27
  state = 0x9E3779B97F4A7C15ull;
  double grid_sum = 0.0, grid_worst = 2.0, far_worst = 2.0;
  int grids = 0, grid_a = 0, grid_i = 0, grid_j = 0, far_grids = 0, far_under = 0;
  for (int a = 16; a <= 128; a *= 2)
    for (int i = 0; i <= 27; i++)
      for (int j = 0; j <= 27; j++) {
        for (int k = 0; k < 2048; k++) lines[k] = 0x100000 + ((uint64_t)(k / a) << j) + ((uint64_t)(k % a) << i);
        if (!corr_distinct(lines, 2048)) continue;
        // Lines 2^32 apart are one line to the table
        if (lines[2047] >> 32) continue;
        corr_shuffle(lines, 2048, &state);
        double kept = corr_walk(lines, 2048) / 2048.0;
        if (i > 20 || j > 20) {
          far_grids++;
          if (kept < 0.5) far_under++;
          if (kept < far_worst) far_worst = kept;
          continue;
        }
        grid_sum += kept;
        grids++;
        if (kept < grid_worst) {
          grid_worst = kept;
          grid_a = a;
          grid_i = i;
          grid_j = j;
        }
      }
  printf("corr grids: %d grids, mean %.1f%%, worst %.1f%% (%d lines 2^%d apart at heads 2^%d apart)\n", grids,
         100.0 * grid_sum / grids, 100.0 * grid_worst, grid_a, grid_i, grid_j);
  printf("corr grids with i or j from 21 to 27: %d grids, %d under 50%%, worst %.1f%%\n", far_grids, far_under,
         100.0 * far_worst);
  expect(grids > 0 && grid_sum / grids >= 0.9, "corr properties: two-level grids keep a mean of 90% or more");
  expect(grid_worst >= 0.4, "corr properties: every two-level grid keeps 40% or more");
  expect(far_grids > 0 && far_worst >= 0.15, "corr properties: grids with i or j from 21 to 27 below 2^32 lines keep 15% or more");

  // Packed lists of 4,096 nodes, twice the length the packed figure is stated for
  static uint64_t long_lines[4096];
  int long_under = 0;
  double long_worst = 2.0;
  for (int size = 16; size <= 4096; size += 8) {
    int count = 0;
    for (int n = 0; n < 4096; n++) {
      uint64_t line = (CORR_PACKED_BASE + (uint64_t)n * (uint64_t)size) >> 6;
      if (count == 0 || long_lines[count - 1] != line) long_lines[count++] = line;
    }
    double kept = (double)corr_walk(long_lines, count) / count;
    if (kept < 0.5) long_under++;
    if (kept < long_worst) long_worst = kept;
  }
  printf("corr packed lists of 4,096 nodes: %d of 511 sizes under 50%%, worst %.1f%%\n", long_under,
         100.0 * long_worst);
  expect(long_worst >= 0.3, "corr properties: packed lists of 4,096 nodes keep 30% or more");
}

// STAMPS
// Fillers are fresh lines on rows of neither way of `line`, each a training
// write once the history holds a line
static uint64_t corr_filler_next;

static uint64_t corr_filler(uint64_t line) {
  uint64_t filler;
  do filler = corr_filler_next++ * 0x41ull + 0x700000;
  while (!corr_apart(filler, &line, 1));
  return filler;
}

static void corr_fill_until(uint64_t line, uint32_t count) {
  int guard = 0;
  while (m.corr_count != count && guard++ < 1024) corr_step(corr_filler(line));
}

// Five lines on both rows of A. A goes to way 0 and B to the free way 1, a
// prediction changes no stamp, C replaces the older A, a training hit makes B
// the younger, and D replaces C. E, written 256 writes after D, has D's stamp,
// so F replaces way 1 on the tie although D is older. G is written 512 writes
// after D, whose age of 0 then hides it behind F.
static void test_corr_stamps(void) {
  uint64_t a = 0x600123;
  uint64_t b = corr_partner(a, 1, 1, 1), c = corr_partner(a, 2, 1, 1), d = corr_partner(a, 3, 1, 1);
  uint64_t e = corr_partner(a, 4, 1, 1), f = corr_partner(a, 5, 1, 1), g = corr_partner(a, 6, 1, 1);
  expect(c != b && d != c && e != d && f != e && g != f, "corr stamps: six partners of A");
  const successor_t *way0 = &m.successor[0][corr_row0(a)], *way1 = &m.successor[1][corr_row1(a)];
  uint64_t candidates[2];
  int count;
  corr_filler_next = 0;
  corr_clear();

  corr_step(a);
  expect_value(m.corr_count, 0, "corr stamps: the first access trains nothing");
  corr_step(corr_filler(a));
  expect(corr_find(a) == 0 && way0->stamp == 0 && m.corr_count == 1, "corr stamps: A allocates way 0 with stamp 0");
  corr_step(b);
  uint64_t after_b = corr_filler(a);
  corr_step(after_b);
  expect(corr_find(b) == 1 && way1->stamp == 2 && m.corr_count == 3, "corr stamps: B allocates the invalid way 1");

  corr_apply(b, 64, 2, candidates, &count);
  expect(count == 1 && candidates[0] == after_b, "corr stamps: B predicts from way 1");
  corr_apply(a, 64, 2, candidates, &count);
  expect(count == 1 && corr_find(a) == 0, "corr stamps: A predicts from way 0");
  expect(way0->stamp == 0 && way1->stamp == 2 && m.corr_count == 3,
         "corr stamps: a prediction changes no stamp and not T");

  corr_apply(corr_filler(a), 64, 2, candidates, &count);
  corr_step(c);
  corr_step(corr_filler(a));
  expect(corr_find(c) == 0 && corr_find(a) < 0 && corr_find(b) == 1, "corr stamps: C replaces the older A in way 0");

  corr_step(b);
  corr_step(corr_filler(a));
  expect(corr_find(b) == 1 && way1->stamp == m.corr_count - 1 && way1->succ1_valid && way1->succ1 == after_b,
         "corr stamps: a training hit moves the successors and the stamp");
  corr_step(d);
  corr_step(corr_filler(a));
  uint32_t stamp_d = way0->stamp;
  expect(corr_find(d) == 0 && corr_find(c) < 0 && corr_find(b) == 1, "corr stamps: D replaces C, now the older");

  corr_fill_until(a, (stamp_d + 255) & 0xFF);
  corr_step(e);
  corr_step(corr_filler(a));
  expect(corr_find(e) == 1 && corr_find(b) < 0 && way1->stamp == stamp_d,
         "corr stamps: E, 256 writes after D, has its stamp");
  corr_step(f);
  corr_step(corr_filler(a));
  expect(corr_find(f) == 1 && corr_find(e) < 0 && corr_find(d) == 0, "corr stamps: on a tie way 1 is replaced");

  corr_fill_until(a, (stamp_d + 255) & 0xFF);
  corr_step(g);
  corr_step(corr_filler(a));
  expect(corr_find(g) == 1 && corr_find(f) < 0 && corr_find(d) == 0,
         "corr stamps: D, untrained for 256 writes, looks younger than F");
}

// ENGINE
#define CORR_BASE 0x500000ull

static void corr_row(uint32_t row) { write_cycle(0x160 + 4 + 4 * 2, row); }

// Hits on fresh lines push earlier misses out of the recent-line filter
static void corr_forget(void) {
  static uint64_t next = 0x900000;
  for (int i = 0; i < 32; i++) touch(PC_Q, next++, 0);
}

static void test_corr_distance(void) {
  // Distance 1: A, B, C, then A predicts B
  start_after_sweep(CORR_ONLY, 1);
  corr_row(0x10201);
  uint64_t a = CORR_BASE, b = CORR_BASE + 1, c = CORR_BASE + 2;
  touch(PC_P, a, 1);
  touch(PC_P, b, 1);
  touch(PC_P, c, 1);
  corr_forget();
  touch(PC_P, a, 1);
  idle(CORR_WAIT);
  expect_value((uint64_t)outstanding(), 1, "corr: distance 1 predicts the next miss");
  expect(issue_from(b, 3, 1) == 0, "corr: successor of A is B, confidence 1");

  // At distance 2, B, N, C, D with N an alias of B (same index and tag)
  // give B's entry succ0 D and succ1 C without any prediction on the way
  for (int degree = 1; degree <= 2; degree++) {
    uint64_t n = corr_alias(b);
    uint64_t d = CORR_BASE + 3;
    expect(corr_index0(n) == corr_index0(b) && corr_tag0(n) == corr_tag0(b) && corr_index1(n) == corr_index1(b) &&
               corr_tag1(n) == corr_tag1(b),
           "corr: N aliases B in both ways");
    start_after_sweep(CORR_ONLY, 1);
    corr_row(degree == 2 ? 0x10202 : 0x10102);
    touch(PC_P, b, 1);
    touch(PC_P, n, 1);
    touch(PC_P, c, 1);
    touch(PC_P, d, 1);
    corr_forget();
    expect_value((uint64_t)outstanding(), 0, "corr: no prediction while training");
    touch(PC_P, b, 1);
    idle(CORR_WAIT);
    if (degree == 1) {
      expect_value((uint64_t)outstanding(), 1, "corr: degree 1 keeps succ0");
      expect(issue_from(d, 3, 1) == 0, "corr: degree 1 line is succ0");
      continue;
    }
    expect_value((uint64_t)outstanding(), 2, "corr: succ0 and succ1 at degree 2");
    expect(issue_from(c, 3, 1) != 0, "corr: succ0 comes first");
    expect(issue_from(d, 3, 1) == 0, "corr: most recent successor");
  }

  // Distance 64: L0 .. L64, then L0 predicts L64
  start_after_sweep(CORR_ONLY, 1);
  corr_row(0x10240);
  for (uint64_t i = 0; i <= 64; i++) {
    touch(PC_P, CORR_BASE + 0x100 + i, 1);
    idle(2);
  }
  for (uint64_t i = 1; i <= 64; i++) touch(PC_P, CORR_BASE + 0x200 + i, 0);
  touch(PC_P, CORR_BASE + 0x100, 1);
  idle(CORR_WAIT);
  expect_value((uint64_t)outstanding(), 1, "corr: distance 64 predicts one line");
  expect(issue_from(CORR_BASE + 0x100 + 64, 3, 1) == 0, "corr: 64 places back");
  touch(PC_P, CORR_BASE + 0x101, 1);
  idle(CORR_WAIT);
  expect_value((uint64_t)outstanding(), 1, "corr: repeat of L0 trained L1, 64 places back");
  expect(issue_from(CORR_BASE + 0x100, 3, 1) == 0, "corr: L1 predicts L0");
}

static void corr_record(uint64_t line, uint64_t successor) {
  touch(PC_P, line, 1);
  touch(PC_P, successor, 1);
  idle(10);
}

static void corr_predictions(int on) {
  idle(8);
  corr_row(on ? 0x10240 : 0x10201);
  corr_forget();
}

// A and B on both rows of each other take way 0 and way 1 and predict from
// there. Predictions at distance 64 train nothing and leave the stamps, so
// C then replaces A, the older.
static void test_corr_ways(void) {
  uint64_t a = CORR_BASE + 0x10, b = corr_partner(a, 1, 1, 1), c = corr_partner(a, 2, 1, 1);
  uint64_t successors[4];
  corr_filler_next = 0;
  for (int i = 0; i < 4; i++) successors[i] = corr_filler(a);
  uint64_t next[3] = {successors[0], successors[1], successors[2]}, other = successors[3];

  start_after_sweep(CORR_ONLY, 1);
  corr_row(0x10201);
  corr_record(a, next[0]);
  expect_value((uint64_t)corr_find(a), 0, "corr ways: first line allocates way 0");
  corr_record(b, next[1]);
  expect_value((uint64_t)corr_find(b), 1, "corr ways: second line allocates the invalid way 1");
  uint32_t stamp0 = m.successor[0][corr_row0(a)].stamp, stamp1 = m.successor[1][corr_row1(a)].stamp;
  uint32_t count = m.corr_count;
  expect(stamp0 != stamp1, "corr ways: the two writes have their own stamps");

  corr_predictions(1);
  touch(PC_P, b, 1);
  idle(CORR_WAIT);
  expect(issue_from(next[1], 3, 1) == 0, "corr ways: hit in way 1");
  touch(PC_P, a, 1);
  idle(CORR_WAIT);
  expect(issue_from(next[0], 3, 1) == 0, "corr ways: hit in way 0");
  expect(m.successor[0][corr_row0(a)].stamp == stamp0 && m.successor[1][corr_row1(a)].stamp == stamp1 &&
             m.corr_count == count,
         "corr ways: a prediction changes no stamp and not T");
  touch(PC_P, other, 1);

  corr_predictions(0);
  corr_record(c, next[2]);
  expect(corr_find(c) == 0 && corr_find(a) < 0 && corr_find(b) == 1, "corr ways: C replaces A, trained longer ago");
  corr_predictions(1);
  touch(PC_P, c, 1);
  idle(CORR_WAIT);
  expect(issue_from(next[2], 3, 1) == 0, "corr ways: C predicts from way 0");
  expect(corr_entry(b) != NULL && corr_entry(b)->succ0 == next[1], "corr ways: B stays in way 1");
  touch(PC_P, a, 1);
  idle(CORR_WAIT);
  expect_value((uint64_t)outstanding(), 0, "corr ways: the replaced line predicts nothing");
}

// At distance 1, A, B and C with B on A's way-0 row: B trains A into way 0,
// and C trains B, which must find that write and take way 1
static void test_corr_near_write(void) {
  for (int both = 0; both <= 1; both++) {
    uint64_t a = CORR_BASE + 0x20, b = corr_partner(a, 1, 1, both), c = CORR_BASE + 0x700;
    start_after_sweep(CORR_ONLY, 1);
    corr_row(0x10201);
    touch(PC_P, a, 1);
    touch(PC_P, b, 1);
    touch(PC_P, c, 1);
    idle(10);
    expect(corr_entry(a) != NULL && corr_find(a) == 0 && corr_entry(a)->succ0 == b,
           both ? "corr near write: A keeps its successor, B on both rows" : "corr near write: A keeps its successor");
    expect(corr_entry(b) != NULL && corr_find(b) == 1 && corr_entry(b)->succ0 == c,
           both ? "corr near write: B is written into way 1, on both rows"
                : "corr near write: B is written into way 1");
  }
}

// Lines 2^32 apart hit on each other's entry
static void test_corr_wrap(void) {
  uint64_t first = CORR_BASE + 0x30, far = corr_alias(first), next = CORR_BASE + 0x900;
  start_after_sweep(CORR_ONLY, 1);
  corr_row(0x10201);
  touch(PC_P, first, 1);
  touch(PC_P, next, 1);
  idle(10);
  expect(corr_entry(first) != NULL && corr_entry(first)->succ0 == next, "corr wrap: the line keeps its successor");
  corr_forget();
  touch(PC_P, far, 1);
  idle(CORR_WAIT);
  expect_value((uint64_t)outstanding(), 1, "corr wrap: a line 2^32 lines on hits");
  expect(issue_from(next, 3, 1) == 0, "corr wrap: with the first line's successor");
}

// A 2,048-node list in the lines from 0x1FC00 to 0x203FF (byte addresses
// 0x7F0000 to 0x80FFFF), walked by the engine in random order, keeps the
// successors that the table alone keeps for the same walk
static void test_corr_straddle(void) {
  static uint64_t nodes[2048];
  uint64_t state = 0x9E3779B97F4A7C15ull;
  for (int i = 0; i < 2048; i++) nodes[i] = 0x1FC00 + (uint64_t)i;
  corr_shuffle(nodes, 2048, &state);
  int alone = 0;
  corr_clear();
  for (int i = 0; i <= 2048; i++) corr_step(nodes[i % 2048]);
  for (int i = 0; i < 2048; i++) {
    const successor_t *entry = corr_entry(nodes[i]);
    alone += entry != NULL && entry->succ0 == nodes[(i + 1) % 2048];
  }

  start_after_sweep(CORR_ONLY, 1);
  corr_row(0x10201);
  for (int i = 0; i < 2048; i++) {
    touch(PC_P, nodes[i], 1);
    idle(2);
  }
  touch(PC_P, nodes[0], 1);
  idle(10);
  int kept = 0;
  for (int i = 0; i < 2048; i++) {
    const successor_t *entry = corr_entry(nodes[i]);
    if (entry != NULL && entry->succ0 == nodes[(i + 1) % 2048]) kept++;
  }
  printf("corr straddle: %d of 2048 nodes keep their successor after one walk\n", kept);
  expect(alone > 1024 && kept == alone, "corr straddle: the engine keeps what the table alone keeps");
}

// M is on both rows of P with other tags, and N has P's indices and tags
static void test_corr_same_index(void) {
  uint64_t p = 0x600123, mline = corr_partner(p, 1, 1, 1), n = corr_alias(p), y = 0x700000;
  expect(corr_tag0(mline) != corr_tag0(p) && corr_tag1(mline) != corr_tag1(p), "same index: M and P differ in tag");
  expect(corr_index0(n) == corr_index0(p) && corr_tag0(n) == corr_tag0(p) && corr_index1(n) == corr_index1(p) &&
             corr_tag1(n) == corr_tag1(p),
         "same index: N has P's indices and tags");
  start_after_sweep(CORR_ONLY, 1);
  corr_row(0x10201);
  touch(PC_P, mline, 1);
  touch(PC_P, y, 1);
  corr_forget();
  touch(PC_P, p, 1);
  touch(PC_P, mline, 1);
  touch(PC_P, n, 1);
  idle(8);
  expect_value((uint64_t)outstanding(), 2, "same index: M predicts, then N sees M's training");
  expect(issue_from(y, 3, 1) == 0, "same index: M predicted before its own training write");
  expect(issue_from(mline, 3, 1) == 0, "same index: N predicts M");
  expect(corr_find(mline) == 0 && corr_find(p) == 1, "same index: P takes way 1 beside M");
}

// Reset and flush set T to 0 and empty the history
static void test_corr_flush_count(void) {
  start_after_sweep(CORR_ONLY, 1);
  corr_row(0x10201);
  expect(m.corr_count == 0 && m.corr_history_count == 0, "corr count: T is 0 after reset");
  for (uint64_t i = 0; i < 5; i++) {
    touch(PC_P, CORR_BASE + 0x40 + i, 1);
    idle(2);
  }
  idle(10);
  expect_value(m.corr_count, 4, "corr count: four training writes");
  write_cycle(0x00C, 0x1);
  idle(2);
  expect(m.corr_count == 0 && m.corr_history_count == 0, "corr count: a flush sets T to 0 and empties the history");
}

// Leave cycles: 2 slots at distance 1, 3 at distance 64. The third leaves
// in p + 8 or p + 10 and its candidates are due 3 or 4 cycles later.
static void test_corr_exit(void) {
  for (int far = 0; far <= 1; far++) {
    start_after_sweep(CORR_ONLY, 1);
    corr_row(far ? 0x10240 : 0x10201);
    uint64_t base = CORR_BASE + 0x1000 * (uint64_t)(far + 1);
    for (uint64_t i = 0; i <= 64; i++) {
      touch(PC_P, base + i, 1);
      idle(2);
    }
    corr_forget();
    if (!far) corr_forget();
    uint64_t trigger = far ? base : base + 63;
    uint64_t p = m.cycle;
    touch(PC_P, base + 0x800, 1);
    touch(PC_P, base + 0x801, 1);
    touch(PC_P, trigger, 1);
    idle_until(far ? p + 13 : p + 10);
    expect_value((uint64_t)outstanding(), 0, far ? "corr exit: nothing due before p + 14" : "corr exit: nothing due before p + 11");
    end_cycle();
    expect_value((uint64_t)outstanding(), 1, far ? "corr exit: leave in p + 10, due in p + 14" : "corr exit: leave in p + 8, due in p + 11");
  }
}

// A learns B at distance 1 and C at distance 2. A flush acting in the due
// cycle ends the access, a disable in force in it loses the candidates, and
// one cycle later neither does.
static void test_corr_due(void) {
  static const char *names[2][2] = {
      {"corr due: flush in the due cycle ends the access", "corr due: flush after the due cycle keeps it"},
      {"corr due: disabled in the due cycle loses the candidates", "corr due: disable after the due cycle keeps them"},
  };
  for (int far = 0; far <= 1; far++) {
    for (int disable = 0; disable <= 1; disable++) {
      for (int late = 0; late <= 1; late++) {
        start_after_sweep(CORR_ONLY, 0);
        corr_row(far ? 0x10202 : 0x10201);
        touch(PC_P, CORR_BASE, 1);
        touch(PC_P, CORR_BASE + 1, 1);
        touch(PC_P, CORR_BASE + 2, 1);
        idle(10);
        corr_forget();
        idle(10);
        uint64_t p = m.cycle;
        touch(PC_P, CORR_BASE, 1);
        uint64_t due = p + 4 + (far ? CORR_DUE_FAR_CYCLES : CORR_DUE_NEAR_CYCLES);
        idle_until(due - 1 + (uint64_t)late);
        if (disable) write_cycle(0x008, SPATIAL_OFF);
        else write_cycle(0x00C, 0x1);
        idle(4);
        int error = issue_from(CORR_BASE + (far ? 2 : 1), 3, 1);
        expect(late ? error == 0 : error != 0, names[disable][late]);
      }
    }
  }
}

static void corr_level0(void) {
  engine_level0(3, CORR_ONLY, 0x10201);
  corr_forget();
}

// Learns base -> base + 1 at distance 1, without a prediction on the way
static void corr_learn(uint64_t base) {
  touch(PC_P, base, 1);
  touch(PC_P, base + 1, 1);
  touch(PC_P, base + 2, 1);
  idle(10);
}

// At level 0 with shift 1 the first prediction passes. A second one ended by
// a flush in its due cycle leaves the counter, so the third is suppressed.
// Each uses a line pair of its own because an older candidate may still be
// the output register kept across the flush.
static void test_corr_due_sampling(void) {
  uint64_t first = CORR_BASE + 0x100, second = CORR_BASE + 0x200, third = CORR_BASE + 0x300;
  for (int late = 0; late <= 1; late++) {
    corr_level0();
    expect_value((uint64_t)apf_model_level(3), 0, "corr sampling: level 0");
    corr_learn(first);
    corr_learn(second);
    corr_forget();
    touch(PC_P, first, 1);
    idle(20);
    uint64_t p = m.cycle;
    touch(PC_P, second, 1);
    idle_until(p + 4 + CORR_DUE_NEAR_CYCLES - 1 + (uint64_t)late);
    write_cycle(0x00C, 0x1);
    idle(SWEEP_DONE_CYCLES);
    corr_learn(third);
    corr_forget();
    touch(PC_P, third, 1);
    idle(CORR_WAIT);
    int error = issue_from(third + 1, 3, 1);
    expect(late ? error == 0 : error != 0,
           late ? "corr sampling: a prediction due before the flush moves the counter"
                : "corr sampling: a prediction ended by the flush does not move the counter");
  }
}

// TABLE SWEEP
static void test_sweep(void) {
  uint32_t data;
  start(0);
  write_cycle(0x008, SPATIAL_ONLY);
  idle(2043 - 1);
  touch(PC_P, SPATIAL_R1, 0);
  touch(PC_P, SPATIAL_R1 + 64, 0);
  expect_read(0x290, 1, "sweep: access leaving in cycle 2047 dropped, in 2048 taken");

  start(0);
  write_cycle(0x008, CORR_ONLY);
  idle(2043 - 1);
  touch(PC_P, CORR_BASE, 1);
  touch(PC_P, CORR_BASE + 64, 1);
  expect_read(0x2D0, 1, "sweep: correlation drops until cycle 2047, one row of each way a cycle");
  idle(40);
  expect_read(0x010, 0, "sweep: STATUS bit 8 clear after both sweeps");

  // Flush in cycle t acts in f = t + 1
  start_after_sweep(SPATIAL_ONLY, 0);
  touch(PC_P, SPATIAL_R1, 0);
  touch(PC_P, SPATIAL_R1 + 64, 0);
  idle(2);
  write_cycle(0x00C, 0x1);
  expect_read(0x290, 1, "sweep: access leaving in f - 1 taken, in f dropped");
  idle(40);
  expect_value((uint64_t)read_status(0x010, &data), 0, "sweep: STATUS readable during the sweep");
  expect_value(data, SWEEP_BIT, "sweep: STATUS bit 8 after a flush");
  idle(2043 - 51);
  touch(PC_P, SPATIAL_R1 + 128, 0);
  touch(PC_P, SPATIAL_R1 + 192, 0);
  expect_read(0x290, 2, "sweep: flush sweep ends after 2048 cycles");

  // Learned patterns are gone after a flush
  start_after_sweep(SPATIAL_ONLY, 1);
  spatial_relearn();
  spatial_fillers(64);
  idle(20);
  write_cycle(0x00C, 0x1);
  idle(SWEEP_DONE_CYCLES);
  touch(PC_P, spatial_line(SPATIAL_R2, 5), 0);
  idle(SPATIAL_WAIT);
  expect_value((uint64_t)outstanding(), 0, "sweep: flush clears the pattern history");
}

// COVERED RULE
// A struct stride of two lines: the stride engine covers the loop from its
// third access, so the stream never proposes the skipped lines
static void test_covered(void) {
  uint64_t a = REGION_LINE + 400;
  start_both(1);
  for (uint64_t i = 0; i < 11; i++) miss_with_pc(0x8000, a + 2 * i, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 24, "covered: stride candidates only");
  expect(issue_from(a + 5, 1, 2) != 0, "covered: stream line a + 5 is not proposed");

  start_stream();
  for (uint64_t i = 0; i < 3; i++) miss_with_pc(0x8000, a + 2 * i, 1);
  idle(4);
  expect_value((uint64_t)outstanding(), 4, "covered: never while the stride engine is disabled");
  expect(issue_from(a + 5, 1, 2) == 0, "covered: stream proposes a + 5 without the stride engine");

  // A covered access is no intake drop
  start_both(0);
  for (uint64_t i = 0; i < 11; i++) miss_with_pc(0x8000, a + 2 * i, 1);
  expect_read(0x250, 0, "covered: no stream intake drop");
}

// COVERED ACCESSES IN THE SPATIAL ENGINE
#define STRIDE_SPATIAL 0xF53u
#define STRIDE_CORR 0xF93u
#define PC_S 0x5A40ull
#define LOOP_LINE 0x800005ull
#define DISTINCT_LINE 0x2000000ull

static uint64_t distinct_index;

// S walks back 4032 bytes an access, so from its third access on it is
// covered, every access is in a page and a spatial region of its own, and
// every stride candidate falls outside the page
static uint64_t loop_line(int i) { return LOOP_LINE - 63 * (uint64_t)i; }

static void loop_access(int lane, int i) { apf_model_train(lane, PC_S, loop_line(i) << 6, 0, 0); }

// One hit on a PC and a spatial region of their own, never covered
static void distinct_access(int lane) {
  apf_model_train(lane, 0x200000 + 4 * distinct_index, (DISTINCT_LINE + 32 * distinct_index) << 6, 0, 0);
  distinct_index++;
}

static void distinct_fillers(int count) {
  for (int i = 0; i < count; i++) {
    distinct_access(0);
    end_cycle();
  }
}

static void start_covered(uint32_t ctrl, int exact) {
  start_after_sweep(ctrl, exact);
  distinct_index = 0;
}

// A first generation for the pattern that a test replays. The 64 fillers end it
// and fill the table, so the test's own 64 allocations replace them as they
// would fill an empty table.
static void covered_first_generation(uint64_t region, int offset, int shared) {
  touch(PC_P, region + (uint64_t)offset, 1);
  touch(PC_P, region + (uint64_t)shared, 1);
  distinct_fillers(64);
}

// X is held when the covered access arrives as its oldest entry: the access
// sets bit 7 and saves X from the next replacement, so P's touch at 9 lands in X
static void test_covered_footprint(void) {
  uint64_t x = loop_line(2) & ~31ull;
  start_covered(STRIDE_SPATIAL, 1);
  covered_first_generation(SPATIAL_R1, 2, 9);
  touch(PC_S, loop_line(0), 0);
  touch(PC_S, loop_line(1), 0);
  touch(PC_P, x + 2, 0);
  distinct_fillers(63);
  touch(PC_S, loop_line(2), 0);
  distinct_fillers(1);
  touch(PC_P, x + 9, 0);
  distinct_fillers(64);
  touch(PC_P, SPATIAL_R2 + 2, 0);
  idle(SPATIAL_WAIT);
  expect_value((uint64_t)outstanding(), 2, "covered footprint: bits 7 and 9 replayed");
  expect(issue_from(SPATIAL_R2 + 7, 2, 2) == 0, "covered footprint: bit set by the covered access");
  expect(issue_from(SPATIAL_R2 + 9, 2, 2) == 0, "covered footprint: entry kept as most recently used");

  // Covered accesses to regions not held leave the table as it was, so R1 is
  // still there for P's touch at 7
  start_covered(STRIDE_SPATIAL, 1);
  covered_first_generation(SPATIAL_R1, 5, 9);
  spatial_learn();
  distinct_fillers(61);
  touch(PC_S, loop_line(0), 0);
  touch(PC_S, loop_line(1), 0);
  for (int i = 2; i < 6; i++) touch(PC_S, loop_line(i), 0);
  touch(PC_P, SPATIAL_R1 + 7, 0);
  distinct_fillers(64);
  touch(PC_P, SPATIAL_R2 + 5, 0);
  idle(SPATIAL_WAIT);
  expect_value((uint64_t)outstanding(), 6, "covered footprint: no allocation, R1 kept");
  static const int order[] = {6, 7, 3, 9, 1, 20};
  int errors = 0;
  for (int i = 0; i < 6; i++) errors += issue_from(SPATIAL_R2 + (uint64_t)order[i], 2, 2) != 0;
  expect_value((uint64_t)errors, 0, "covered footprint: R1 with bit 7 replayed in order");
}

// Covered accesses enter the spatial intake FIFO
static void test_covered_intake(void) {
  start(0);
  write_cycle(0x008, STRIDE_SPATIAL);
  for (int i = 0; i < 4; i++) {
    loop_access(0, i);
    end_cycle();
  }
  expect_read(0x290, 4, "covered intake: sweep drops count covered accesses");

  // Two allocations a cycle fill the FIFO, and lane 1 finds it full from p = 7
  start_covered(STRIDE_SPATIAL, 0);
  touch(PC_S, loop_line(0), 0);
  touch(PC_S, loop_line(1), 0);
  idle(10);
  for (int p = 0; p < 9; p++) {
    distinct_access(0);
    if (p < 7) distinct_access(1);
    else loop_access(1, p - 5);
    end_cycle();
  }
  expect_read(0x290, 2, "covered intake: covered accesses that find the FIFO full are counted");

  // A covered access pairs only with an access of its own region. The
  // trigger's candidates are due in p + 10 when it is the second of a pair and
  // in p + 11 after an access of another region.
  for (int variant = 0; variant < 3; variant++) {
    static const char *names[3][2] = {
        {"covered pairs: two regions, nothing in p + 10", "covered pairs: two regions, trigger due in p + 11"},
        {"covered pairs: one region, nothing in p + 10", "covered pairs: one region, trigger of p + 1 due in p + 11"},
        {"covered pairs: covered first allocates nothing, its pair's second allocates, due in p + 10",
         "covered pairs: second of the pair triggers"},
    };
    uint64_t region = loop_line(2) & ~31ull;
    start_covered(STRIDE_SPATIAL, 1);
    covered_first_generation(SPATIAL_R1, 5, 9);
    spatial_learn();
    touch(PC_S, loop_line(0), 0);
    touch(PC_S, loop_line(1), 0);
    distinct_fillers(62);
    idle(20);
    uint64_t p = m.cycle;
    if (variant == 0) {
      loop_access(0, 2);
      apf_model_train(1, PC_P, (SPATIAL_R2 + 5) << 6, 0, 0);
      end_cycle();
    } else if (variant == 1) {
      apf_model_train(0, PC_Q, (region + 30) << 6, 0, 0);
      loop_access(1, 2);
      end_cycle();
      touch(PC_P, SPATIAL_R2 + 5, 0);
    } else {
      loop_access(0, 2);
      apf_model_train(1, PC_P, (region + 5) << 6, 0, 0);
      end_cycle();
    }
    uint64_t due = variant == 2 ? p + 10 : p + 11;
    idle_until(due - 1);
    expect_value((uint64_t)outstanding(), 0, names[variant][0]);
    end_cycle();
    expect_value((uint64_t)outstanding(), 5, names[variant][1]);
    end_cycle();
    expect_replay(variant == 2 ? region : SPATIAL_R2, names[variant][1]);
  }

  // A flush acts in p + 5. The covered second leaves with an access of its
  // own region in p + 4, and after an access of another region in p + 5, where
  // the sweep drops it.
  for (int paired = 0; paired <= 1; paired++) {
    start_covered(STRIDE_SPATIAL, 0);
    touch(PC_S, loop_line(0), 0);
    touch(PC_S, loop_line(1), 0);
    idle(10);
    if (paired) apf_model_train(0, PC_Q, ((loop_line(2) & ~31ull) + 30) << 6, 0, 0);
    else distinct_access(0);
    loop_access(1, 2);
    end_cycle();
    idle(3);
    write_cycle(0x00C, 0x1);
    expect_read(0x290, paired ? 0 : 1,
                paired ? "covered pairs: covered second of one region leaves before the flush"
                       : "covered pairs: covered second of another region is dropped by the sweep");
  }
}

// A loop of four misses, then its second line again on another PC: the
// correlation engine predicts the third when the loop stayed uncovered
static void run_region_stride(uint32_t ctrl, int large_page, int64_t step, int learns, const char *name) {
  uint64_t first = 0x3000000 + 10;
  char text[96];
  start_covered(ctrl, 1);
  corr_row(0x10201);
  for (int i = 0; i < 4; i++) {
    apf_model_train(0, PC_S, (first + (uint64_t)(step * i)) << 6, 1, large_page);
    end_cycle();
  }
  distinct_fillers(32);
  apf_model_train(0, PC_P, (first + (uint64_t)step) << 6, 1, large_page);
  end_cycle();
  idle(CORR_WAIT);
  snprintf(text, sizeof text, "%s: correlation candidates", name);
  expect_value((uint64_t)outstanding(), (uint64_t)learns, text);
  if (!learns) return;
  snprintf(text, sizeof text, "%s: third line of the loop", name);
  expect(issue_from(first + (uint64_t)(2 * step), 3, 1) == 0, text);
}

static void test_covered_region(void) {
  run_region_stride(STRIDE_CORR, 0, 64, 1, "covered region: stride 4 KiB in a 4 KiB region stays uncovered");
  run_region_stride(STRIDE_CORR, 0, 63, 0, "covered region: stride 4032 B is covered");
  run_region_stride(STRIDE_CORR, 1, -32768, 1, "covered region: stride -2 MiB in a 2 MiB region is uncovered");
  run_region_stride(STRIDE_CORR, 1, -32767, 0, "covered region: stride 64 B short of -2 MiB is covered");
  run_region_stride(STRIDE_CORR & ~0x2u, 1, 64, 1, "covered region: large page in 4 KiB region mode");
}

// DISABLE IN MID-OPERATION
static void test_disable(void) {
  // The active generation table survives a disable
  start_after_sweep(SPATIAL_ONLY, 1);
  spatial_relearn();
  idle(10);
  write_cycle(0x008, SPATIAL_OFF);
  idle(10);
  write_cycle(0x008, SPATIAL_ONLY);
  spatial_fillers(64);
  touch(PC_P, SPATIAL_R2 + 5, 0);
  idle(SPATIAL_WAIT);
  expect_replay(SPATIAL_R2, "disable: generation kept");

  // R1's write is still buffered when the disable acts
  start_after_sweep(SPATIAL_ONLY, 1);
  spatial_relearn();
  spatial_fillers(64);
  idle(3);
  write_cycle(0x008, SPATIAL_OFF);
  idle(20);
  write_cycle(0x008, SPATIAL_ONLY);
  idle(5);
  touch(PC_P, SPATIAL_R2 + 5, 0);
  idle(SPATIAL_WAIT);
  expect_replay(SPATIAL_R2, "disable: buffered write kept");

  // With the table full, four writes in q + 4 .. q + 7 fill the buffer. The
  // engine is disabled in q + 9 only, and the buffer drains then, so the writes
  // of q + 10 and q + 11 find room.
  start_after_sweep(SPATIAL_ONLY, 0);
  spatial_fillers(64);
  idle(20);
  for (int i = 0; i < 4; i++) touch(PC_Q, SPATIAL_FILL + 32 * (uint64_t)(64 + i), 0);
  idle(2);
  for (int i = 4; i < 6; i++) touch(PC_Q, SPATIAL_FILL + 32 * (uint64_t)(64 + i), 0);
  write_cycle(0x008, SPATIAL_OFF);
  write_cycle(0x008, SPATIAL_ONLY);
  idle(20);
  expect_read(0x31C, 0, "disable: the write buffer drains while the engine is disabled");

  // Correlation history and successors survive disables
  start_after_sweep(CORR_ONLY, 1);
  corr_row(0x10201);
  touch(PC_P, CORR_BASE, 1);
  idle(10);
  write_cycle(0x008, SPATIAL_OFF);
  idle(10);
  write_cycle(0x008, CORR_ONLY);
  touch(PC_P, CORR_BASE + 1, 1);
  corr_forget();
  write_cycle(0x008, SPATIAL_OFF);
  idle(10);
  write_cycle(0x008, CORR_ONLY);
  touch(PC_P, CORR_BASE, 1);
  idle(CORR_WAIT);
  expect_value((uint64_t)outstanding(), 1, "disable: correlation history and table kept");
  expect(issue_from(CORR_BASE + 1, 3, 1) == 0, "disable: successor learned across the disable");

  // Candidates of an access that left just before the disable may still issue
  start_after_sweep(SPATIAL_ONLY, 1);
  spatial_relearn();
  spatial_fillers(64);
  uint64_t p = m.cycle;
  touch(PC_P, SPATIAL_R2 + 5, 0);
  idle_until(p + 10);
  expect_value((uint64_t)outstanding(), 5, "disable: replay before the disable");
  write_cycle(0x008, SPATIAL_OFF);
  expect_value((uint64_t)outstanding(), 0, "disable: candidates become optional");
  expect(issue_from(SPATIAL_R2 + 6, 2, 2) == 0, "disable: optional candidate may issue");

  // Sweep drops count while the engine is disabled
  start(0);
  write_cycle(0x008, SPATIAL_ONLY);
  touch(PC_P, SPATIAL_R1, 0);
  write_cycle(0x008, SPATIAL_OFF);
  expect_read(0x290, 1, "disable: spatial sweep drop of a disabled engine");
  start(0);
  write_cycle(0x008, CORR_ONLY);
  touch(PC_P, CORR_BASE, 1);
  write_cycle(0x008, SPATIAL_OFF);
  expect_read(0x2D0, 1, "disable: correlation sweep drop of a disabled engine");
}

// COUNTER EVENT CYCLES
static void expect_settled(uint32_t addr, uint32_t want, int lead, const char *name) {
  uint32_t data;
  char text[96];
  idle(lead - 1);
  snprintf(text, sizeof text, "%s: open one cycle early", name);
  expect_value((uint64_t)read_status(addr, &data), 2, text);
  snprintf(text, sizeof text, "%s: settled", name);
  expect_value((uint64_t)read_status(addr, &data), 0, text);
  expect_value(data, want, text);
}

static void test_event_cycles(void) {
  // A full-FIFO drop counts from its port cycle p = 7
  start_covered(SPATIAL_ONLY, 0);
  for (int p = 0; p < 8; p++) {
    distinct_access(0);
    distinct_access(1);
    end_cycle();
  }
  expect_settled(0x290, 1, 4, "event cycle: full-FIFO drop in p + 5");

  // A sweep drop counts from its leave cycle p + 4
  start(0);
  write_cycle(0x008, SPATIAL_ONLY);
  touch(PC_P, SPATIAL_R1, 0);
  expect_settled(0x290, 1, 8, "event cycle: sweep drop in p + 9");

  // A pattern write drop counts from the leave of the allocation in p + 4
  start_after_sweep(SPATIAL_ONLY, 0);
  spatial_fillers(64 + 8);
  expect_settled(0x31C, 4, 8, "event cycle: pattern write drop in p + 9");
}

// Stream exit in p + 4 exactly
static void test_stream_exit(void) {
  uint64_t b = REGION_LINE + 40;
  start_stream();
  miss_run(b, 1, 3, 1);
  idle(2);
  expect_value((uint64_t)outstanding(), 0, "stream exit: not in p + 3");
  end_cycle();
  expect_value((uint64_t)outstanding(), 4, "stream exit: in p + 4");
}

// EPOCH REGISTERS
static void test_epoch_registers(void) {
  start(0);
  filler_index = 0;
  write_cycle(0x020, 1024);
  write_cycle(0x008, 0x113);
  mesh_level = 1;
  for (int cycle = 0; cycle < 1024; cycle++) {
    filler(cycle >= 10 && cycle < 30 ? 1 : 0);
    if (cycle < 40) apf_model_issue(0x3000000 + filler_index, 0, 0, 1);
    if (cycle >= 100 && cycle < 140) apf_model_feedback(2, 0x77, 0, 0, 0);
    else if (cycle >= 200 && cycle < 210) apf_model_feedback(1, 0x77, 0, 0, 0);
    else if (cycle >= 300 && cycle < 340) apf_model_feedback(3, 0x77, 0, 0, 0);
    else if (cycle >= 400 && cycle < 403) apf_model_feedback(3, 0x77, 3, 0, 0);
    end_cycle();
    if (cycle == 0) mesh_level = 0;
  }
  expect_value((uint64_t)apf_model_level(0), 3, "epoch: useless counts stay out of the level rules");

  // Reads in b + 1 .. b + 8 may return the old value, b being the boundary cycle
  uint32_t data;
  idle(7);
  expect_value((uint64_t)read_status(0x400, &data), 2, "epoch: register open in b + 8");
  expect_value((uint64_t)read_status(0x014, &data), 0, "epoch: LEVELS settled in b + 9");
  expect_value(data, 0x2223, "epoch: LEVELS value in b + 9");
  idle(10);
  static const uint32_t expected[][2] = {
      {0x400, 40}, {0x404, 50}, {0x408, 10}, {0x40C, 40}, {0x43C, 3},
      {0x440, 20}, {0x444, 0},  {0x448, 1},  {0x414, 0},  {0x014, 0x2223},
  };
  for (unsigned i = 0; i < sizeof expected / sizeof expected[0]; i++) {
    char name[64];
    snprintf(name, sizeof name, "epoch register 0x%03x", expected[i][0]);
    expect_read(expected[i][0], expected[i][1], name);
  }

  // Only reset clears the epoch registers
  write_cycle(0x00C, 0x2);
  expect_read(0x318, 0, "epoch: counters cleared");
  expect_read(0x400, 40, "epoch: clear-counters keeps the epoch registers");
  expect_read(0x448, 1, "epoch: clear-counters keeps the mesh load");
  write_cycle(0x00C, 0x1);
  expect_read(0x440, 20, "epoch: flush keeps the epoch registers");
  start(0);
  expect_read(0x400, 0, "epoch: reset clears the epoch registers");

  filler_index = 0;
  write_cycle(0x020, 1024);
  run_epoch(40, 0, 0, 0, 0);
  idle(7);
  expect_value((uint64_t)read_status(0x014, &data), 2, "epoch: LEVELS open in b + 8");
  expect_value((uint64_t)read_status(0x400, &data), 0, "epoch: register settled in b + 9");
  expect_value(data, 40, "epoch: register value in b + 9");
}

// SAMPLE WINDOW
// Below the 32 samples of reset an engine keeps its counts, and the epoch that
// brings I to 32 judges them all
static void test_sample_window(void) {
  static const struct {
    int issues;
    int late_merges;
    uint32_t registers[4];
    uint32_t levels;
    const char *name;
  } epochs[] = {
      {20, 2, {20, 2, 2, 3}, 0x1111, "window: 20 issued are not judged"},
      {20, 0, {40, 2, 2, 3}, 0x1110, "window: carried counts are judged"},
      {10, 0, {10, 0, 0, 0}, 0x1110, "window: counts restart after a sampled judgement"},
      {10, 4, {20, 4, 4, 0}, 0x1110, "window: counts carry again"},
  };
  start(0);
  filler_index = 0;
  write_cycle(0x020, 1024);
  for (int i = 0; i < 3; i++) {
    apf_model_feedback(3, 0x77, 0, 0, 0);
    end_cycle();
  }
  for (unsigned k = 0; k < sizeof epochs / sizeof epochs[0]; k++) {
    run_epoch(epochs[k].issues, 0, epochs[k].late_merges, 0, 0);
    idle(16);
    for (uint32_t r = 0; r < 4; r++) {
      char name[96];
      snprintf(name, sizeof name, "%s: register 0x%03x", epochs[k].name, 0x400 + 4 * r);
      expect_read(0x400 + 4 * r, epochs[k].registers[r], name);
    }
    expect_read(0x014, epochs[k].levels, epochs[k].name);
  }

  // Flush and counter clear keep the carried counts, reset clears them
  write_cycle(0x00C, 0x3);
  run_epoch(12, 0, 0, 0, 0);
  idle(16);
  expect_read(0x400, 32, "window: flush and counter clear keep the carry");
  expect_read(0x014, 0x1110, "window: carried 32 issued judged at level 0");
  run_epoch(0, 0, 0, 0, 0);
  idle(16);
  expect_read(0x400, 0, "window: carried 32 issued restart");
  start(0);
  filler_index = 0;
  write_cycle(0x020, 1024);
  run_epoch(12, 0, 0, 0, 0);
  idle(16);
  expect_read(0x400, 12, "window: reset clears the carry");
}

// TABLE SIZES
// Written against the size macros, so they hold at either configuration
static int error_has(const char *text) { return strstr(apf_model_last_error(), text) != NULL; }

static void test_table_sizes(void) {
  // Recent-line filter
  start(0);
  for (uint64_t i = 0; i <= RECENT_LINES; i++) touch(0x40, 0x700000 + i, 0);
  touch(0x40, 0x700001, 0);
  touch(0x40, 0x700000, 0);
  settle();
  expect_value(apf_model_counter(APF_CNT_FILTERED), 1, "sizes: the recent-line filter keeps its last lines");

  // Stride sets and ways, h = pc[17:2] for a short PC
  start(0);
  for (uint32_t k = 0; k <= STRIDE_WAYS; k++) touch(4 * (1 + k * STRIDE_SETS), 0x710000 + 64 * (uint64_t)k, 0);
  int valid = 0;
  int first = 0;
  for (int w = 0; w < STRIDE_WAYS; w++) {
    valid += m.table[1][w].valid;
    if (m.table[1][w].valid && m.table[1][w].tag == 0) first = 1;
    expect(!m.table[0][w].valid, "sizes: one stride set per low hash bits");
  }
  expect_value((uint64_t)valid, STRIDE_WAYS, "sizes: every stride way of the set taken");
  expect(!first, "sizes: the pseudo-LRU victim is the first way filled");

  // Pollution filter, hash bit 11 lies above the index of a smaller filter
  start(0);
  apf_model_feedback(0, 0x123, 0, 1, 0x720000);
  end_cycle();
  apf_model_train(0, 0x40, (0x720000ull ^ 0x800) << 6, 1, 0);
  end_cycle();
  settle();
  expect_value(apf_model_counter(APF_CNT_POLLUTION_HIT), POLLUTION_BITS < 4096 ? 1 : 0,
               "sizes: the pollution filter takes the low hash bits");

  // Stream trackers, one 4 KiB page each
  start(0);
  for (uint64_t k = 0; k <= STREAM_TRACKERS; k++) touch(0x800 + 4 * k, 0x740000 + 64 * k, 1);
  idle(8);
  valid = 0;
  first = 0;
  for (int i = 0; i < STREAM_TRACKERS; i++) {
    valid += m.tracker[i].valid;
    if (m.tracker[i].valid && m.tracker[i].region == 0x740000 >> 6) first = 1;
  }
  expect_value((uint64_t)valid, STREAM_TRACKERS, "sizes: every tracker taken");
  expect(!first, "sizes: the least recently used tracker is replaced");

  // Recent-issue filter, with each request filled in the next cycle
  start(0);
  for (uint64_t i = 0; i <= RECENT_ISSUES; i++) {
    apf_model_issue(0x750000 + i, 0, 0, 1);
    end_cycle();
    apf_model_feedback(0, 0x750000 + i, 0, 0, 0);
    end_cycle();
  }
  apf_model_issue(0x750001, 0, 0, 1);
  expect(error_has("issued lines"), "sizes: the second line is still in the recent-issue filter");
  end_cycle();
  apf_model_issue(0x750000, 0, 0, 1);
  expect(!error_has("issued lines"), "sizes: the first line has left the recent-issue filter");
  end_cycle();

  // In-flight entries bound the outstanding count under the cap of 48
  start(0);
  for (uint64_t i = 0; i < INFLIGHT_ENTRIES; i++) {
    apf_model_issue(0x760000 + i, 0, 0, 1);
    expect(!error_has("in flight,"), "sizes: a request below the in-flight limit");
    end_cycle();
  }
  apf_model_issue(0x760000 + INFLIGHT_ENTRIES, 0, 0, 1);
  expect(error_has("in flight,"), "sizes: no request past the in-flight entries");
  end_cycle();

  // The pattern sweep takes one cycle per entry and the successor sweep one
  // per set. An access leaving in the last cycle of the second is dropped.
  start(0);
  write_cycle(0x008, CORR_ONLY);
  idle(CORR_SWEEP_CYCLES - 5 - 1);
  touch(PC_P, CORR_BASE, 1);
  touch(PC_P, CORR_BASE + 64, 1);
  expect_read(0x2D0, 1, "sizes: the correlation sweep takes one cycle per row");
  start(0);
  idle(SWEEP_LONGEST - 12);
  expect_read(0x010, SWEEP_BIT, "sizes: the longer sweep runs");
  idle(20);
  expect_read(0x010, 0, "sizes: the sweeps end after their last entry or set");

  // Correlation history, at its own depth and one beyond
  for (int extra = 0; extra <= (CORR_HISTORY < 64); extra++) {
    int distance = CORR_HISTORY + extra;
    start_after_sweep(CORR_ONLY, 1);
    corr_row(0x10200u | (uint32_t)distance);
    for (int i = 0; i <= distance; i++) {
      touch(PC_P, CORR_BASE + 0x100 + (uint64_t)i, 1);
      idle(2);
    }
    corr_forget();
    touch(PC_P, CORR_BASE + 0x100, 1);
    idle(CORR_WAIT);
    expect_value((uint64_t)outstanding(), extra ? 0 : 1,
                 extra ? "sizes: a distance beyond the history does not train" : "sizes: the deepest history line trains");
  }
}

// RESTART ON TURN-ON AND MODE CHANGE
#define CTRL_STRIDE_OFF 0xFE3u
#define CTRL_STRIDE_STATIC 0xEF3u
#define FBCTL_ONE_SAMPLE 0x04003001u

static void expect_epoch(uint32_t issued, uint32_t useful, uint32_t levels, const char *name) {
  char text[96];
  idle(16);
  snprintf(text, sizeof text, "%s: issued", name);
  expect_read(0x400, issued, text);
  snprintf(text, sizeof text, "%s: useful", name);
  expect_read(0x404, useful, text);
  snprintf(text, sizeof text, "%s: levels", name);
  expect_read(0x014, levels, text);
}

// One epoch of 1,024 accesses whose boundary cycle carries a CTRL write, one
// issue and one late merge, after issues and late merges in its first cycles
static void run_epoch_write_at_boundary(uint32_t ctrl, int issues, int late_merges) {
  for (int cycle = 0; cycle < 1024; cycle++) {
    int boundary = cycle == 1023;
    if (boundary) expect_value((uint64_t)apf_model_apb_write(0x008, ctrl, 0xF), 0, "restart: boundary write");
    filler(0);
    if (cycle < issues || boundary) apf_model_issue(0x3000000 + filler_index, 0, 0, 1);
    if ((cycle >= 100 && cycle < 100 + late_merges) || boundary) apf_model_feedback(1, 0x77, 0, 0, 0);
    end_cycle();
  }
}

static void test_restart(void) {
  // Turn-on: the events of the write's cycle count, those before it do not
  start(0);
  filler_index = 0;
  write_cycle(0x020, 1024);
  run_epoch(20, 0, 0, 0, 0);
  expect_epoch(20, 0, 0x1111, "restart: 20 issued carried");
  write_cycle(0x008, CTRL_STRIDE_OFF);
  apf_model_issue(0x3800000, 0, 0, 1);
  apf_model_feedback(2, 0x77, 0, 0, 0);
  end_cycle();
  expect_value((uint64_t)apf_model_apb_write(0x008, MODEL_CTRL_RESET, 0xF), 0, "restart: turn-on write");
  apf_model_issue(0x3800001, 0, 0, 1);
  apf_model_feedback(2, 0x77, 0, 0, 0);
  end_cycle();
  run_epoch(20, 0, 0, 0, 0);
  expect_epoch(21, 1, 0x1111, "restart: turn-on drops the carry");

  // Global enable cleared and set again turns every engine on
  run_epoch(30, 0, 0, 0, 0);
  expect_epoch(51, 1, 0x1110, "restart: carried 51 issued judged");
  run_epoch(20, 0, 0, 0, 0);
  write_cycle(0x008, MODEL_CTRL_RESET & ~1u);
  write_cycle(0x008, MODEL_CTRL_RESET);
  run_epoch(20, 0, 0, 0, 0);
  expect_epoch(20, 0, 0x1110, "restart: global turn-on drops the carry");

  // Turning off, an unchanged value and a refused write restart nothing
  start(0);
  filler_index = 0;
  write_cycle(0x020, 1024);
  run_epoch(20, 0, 0, 0, 0);
  write_cycle(0x008, MODEL_CTRL_RESET);
  write_cycle(0x008, CTRL_STRIDE_OFF);
  expect_value((uint64_t)write_cycle(0x008, CTRL_STRIDE_OFF & ~0x20u), 0, "restart: stream off as well");
  write_cycle(0x008, CTRL_STRIDE_OFF);
  expect_value((uint64_t)apf_model_apb_write(0x008, MODEL_CTRL_RESET, 0x3), 1, "restart: partial write refused");
  end_cycle();
  write_cycle(0x008, CTRL_STRIDE_OFF);
  run_epoch(12, 0, 0, 0, 0);
  expect_epoch(32, 0, 0x1110, "restart: disabled engine keeps the carry, refused write ignored");

  // A mode change, either way, restarts the counts
  start(0);
  filler_index = 0;
  write_cycle(0x020, 1024);
  run_epoch(20, 0, 0, 0, 0);
  write_cycle(0x008, CTRL_STRIDE_STATIC);
  run_epoch(20, 0, 0, 0, 0);
  expect_epoch(20, 0, 0x1111, "restart: adaptive to static");
  write_cycle(0x008, MODEL_CTRL_RESET);
  run_epoch(20, 0, 0, 0, 0);
  expect_epoch(20, 0, 0x1111, "restart: static to adaptive");
  write_cycle(0x008, MODEL_CTRL_RESET);
  run_epoch(12, 0, 0, 0, 0);
  expect_epoch(32, 0, 0x1110, "restart: unchanged mode keeps the carry");

  // A write in the boundary cycle: the ending epoch judges that cycle's events
  // alone, in the new mode. Counted from the start, 41 issued and 41 late
  // merges would climb to 3.
  start(0);
  filler_index = 0;
  write_cycle(0x020, 1024);
  write_cycle(0x028, FBCTL_ONE_SAMPLE);
  write_cycle(0x008, CTRL_STRIDE_STATIC);
  run_epoch_write_at_boundary(MODEL_CTRL_RESET, 40, 40);
  expect_value((uint64_t)apf_model_level(0), 3, "restart: boundary to adaptive judges 1 issued, 1 late");
  expect_epoch(1, 1, 0x1113, "restart: boundary to adaptive");

  start(0);
  filler_index = 0;
  write_cycle(0x020, 1024);
  write_cycle(0x028, FBCTL_ONE_SAMPLE);
  run_epoch_write_at_boundary(CTRL_STRIDE_STATIC, 40, 0);
  expect_epoch(1, 1, 0x1112, "restart: boundary to static is not moved");

  start(0);
  filler_index = 0;
  write_cycle(0x020, 1024);
  write_cycle(0x028, FBCTL_ONE_SAMPLE);
  run_epoch_write_at_boundary(CTRL_STRIDE_OFF, 40, 0);
  expect_epoch(41, 1, 0x1111, "restart: boundary turn-off keeps the counts");
}

// LLC SAMPLING PER ENGINE
// Stride and stream lines below the L2-fill threshold of 3, each engine with
// its own counter: the first and third load of each engine are sampled
static void test_llc_per_engine(void) {
  uint64_t x = REGION_LINE + 3000;
  uint64_t y = REGION_LINE + 6000;
  for (int variant = 0; variant < 2; variant++) {
    start_both(0);
    expect_value((uint64_t)write_cycle(0x018, 0x1330), 0, "llc: threshold 3, shift 1");
    for (uint64_t i = 0; i < 3; i++) access_at(0x1000, (x + 2 * i) << 6, 1);
    for (uint64_t i = 0; i < 3; i++) miss_with_pc(0x9000 + 0x100 * i, y + i, 1);
    idle(4);
    uint64_t next[2] = {x + 6, y + 3};
    if (variant == 1) {
      expect(apf_model_issue(next[0], 0, 0, 1) == 0, "llc: stride's first load sampled");
      end_cycle();
      expect(apf_model_issue(next[1], 1, 1, 2) != 0, "llc: stream's first load must be sampled too");
      end_cycle();
      continue;
    }
    int errors = 0;
    for (int i = 0; i < 8; i++) {
      int source = i & 1;
      int fill = (i >> 1) & 1;
      errors += apf_model_issue(next[source], fill, source, source + 1) != 0;
      end_cycle();
      next[source] += source ? 1 : 2;
    }
    expect_value((uint64_t)errors, 0, "llc: alternating engines are each sampled one in two");
  }

  // An L2-fill candidate of one engine leaves the other's counter alone
  start_both(0);
  write_cycle(0x018, 0x1230);
  for (uint64_t i = 0; i < 3; i++) access_at(0x1000, (x + 2 * i) << 6, 1);
  for (uint64_t i = 0; i < 3; i++) miss_with_pc(0x9000 + 0x100 * i, y + i, 1);
  idle(4);
  expect(apf_model_issue(y + 3, 0, 1, 2) == 0, "llc: stream line fills the L2 at threshold 2");
  end_cycle();
  expect(apf_model_issue(x + 6, 0, 0, 1) == 0, "llc: stride's first LLC-only load sampled");
  end_cycle();
  expect(apf_model_issue(x + 8, 1, 0, 1) == 0, "llc: stride's second not sampled");
  end_cycle();
}

// THROUGHPUT
static void test_speed(void) {
  start(0);
  uint64_t seed = 12345;
  uint64_t pending[16] = {0};
  clock_t begin = clock();
  for (uint64_t cycle = 0; cycle < 500000; cycle++) {
    for (int lane = 0; lane < 2; lane++) {
      seed = seed * 6364136223846793005ull + 1442695040888963407ull;
      uint64_t stream_id = (seed >> 40) & 15;
      uint64_t addr = 0x10000000 + stream_id * 0x200000 + ((cycle * (stream_id + 1) * 64) & 0x1FFFFF);
      apf_model_train(lane, 0x1000 + 4 * stream_id, addr, (int)((seed >> 20) & 1), 1);
    }
    uint64_t line = 0x50000000 + cycle;
    apf_model_issue(line, 0, 0, 3);
    if (pending[cycle & 15]) apf_model_feedback(0, pending[cycle & 15], 0, 0, 0);
    pending[cycle & 15] = line;
    end_cycle();
  }
  double seconds = (double)(clock() - begin) / CLOCKS_PER_SEC;
  printf("model speed: 1000000 accesses in %.2f s\n", seconds);
  expect(seconds < 10.0, "a million accesses within 10 s");
}

int main(void) {
  // Checks skipped at the reduced sizes depend on the full tables, as noted
  // on each, and the table-size checks cover the reduced tables instead.
  test_reset_values();
  test_apb_errors();
  test_stride_trigger();
  if (FULL_SIZES) test_stride_region();  // more requests in flight than 8 entries hold
  test_stride_subline();
  if (FULL_SIZES) test_stride_plru();  // eight ways, two in the reduced table
  test_issue_rules();
  test_counters();
  test_counter_preload();
  test_flush();
  test_refetch();
  if (FULL_SIZES) test_status();  // sweep bit read past the 64-cycle sweep
  if (FULL_SIZES) test_status_relaxed();  // sweep bit read past the 64-cycle sweep
  test_pollution();
  test_levels();
  test_generation();
  test_level0_sampling();
  test_level_decay();
  test_level_hold();
  test_level_backoff();
  test_level_static();
  {
    if (FULL_SIZES) test_stream_ascending();  // bursts longer than 8 in-flight entries
    test_stream_descending();
    test_stream_window();
    if (FULL_SIZES) test_stream_trackers();  // 32 trackers
    if (FULL_SIZES) test_stream_distance();  // bursts longer than 8 in-flight entries
    test_stream_interleaved();
    if (FULL_SIZES) test_stream_page_size();  // bursts longer than 8 in-flight entries
    if (FULL_SIZES) test_stream_intake();  // 8-entry intake FIFO
    test_stream_settings();
    if (FULL_SIZES) test_stream_with_stride();  // 8 in-flight and recent-issue entries
    test_stream_sampling();
  }
  test_stream_exit();
  test_covered();
  if (FULL_SIZES) test_spatial_replay();  // 64 fillers, whose writes alias in 64 pattern entries
  if (FULL_SIZES) test_spatial_confirm();  // 64 fillers, whose writes alias in 64 pattern entries
  if (FULL_SIZES) test_spatial_buffer();  // 4-entry write buffer and 64 generations
  if (FULL_SIZES) test_spatial_pairs();  // 64 fillers, whose writes alias in 64 pattern entries
  if (FULL_SIZES) test_spatial_apply();  // 64 fillers, whose writes alias in 64 pattern entries
  if (FULL_SIZES) test_spatial_due_sampling();  // 64 fillers, whose writes alias in 64 pattern entries
  test_corr_index();
  test_corr_stamps();
  if (FULL_SIZES) test_corr_list_properties();  // lists of 2,048 lines in 64 entries
  test_corr_ways();
  test_corr_near_write();
  test_corr_wrap();
  if (FULL_SIZES) test_corr_straddle();  // 2,048 nodes in 64 entries
  if (FULL_SIZES) test_corr_distance();  // distance 64, beyond the 8-line history
  test_corr_same_index();
  test_corr_flush_count();
  if (FULL_SIZES) test_corr_exit();  // distance 64, beyond the 8-line history
  test_corr_due();
  test_corr_due_sampling();
  if (FULL_SIZES) test_sweep();  // sweeps of 2,048 cycles
  if (FULL_SIZES) test_covered_footprint();  // 64 fillers, whose writes alias in 64 pattern entries
  if (FULL_SIZES) test_covered_intake();  // 8-entry intake FIFO
  if (FULL_SIZES) test_covered_region();  // loop lines 4 KiB apart share a set and a tag
  if (FULL_SIZES) test_disable();  // 64 fillers, whose writes alias in 64 pattern entries
  if (FULL_SIZES) test_event_cycles();  // 8-entry intake FIFO and 4-entry write buffer
  test_epoch_registers();
  test_sample_window();
  test_table_sizes();
  test_restart();
  test_llc_per_engine();
  test_speed();
  printf("model self-test: %d passed, %d failed\n", passed, failed);
  return failed != 0;
}
