#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <ucontext.h>

#include "../../sw/cfec_regs.h"

enum { OP_DONE = 0, OP_WRITE = 1, OP_READ = 2 };

#define STACK_BYTES (256 * 1024)

static ucontext_t simulator_context;
static ucontext_t software_context;
static char *stack;
static int pending_op;
static uint32_t pending_offset;
static uint32_t pending_data;
static uint32_t reply_data;
static uint32_t reply_resp;
static int failures;
static int build_l;
static int build_encoder;
static int build_tail;
static int program;
static int request_ready;

/* BUS ACCESS */
/* The test runs as a coroutine and switches back to the simulator for every
 * access. Exported tasks cannot wait for a clock in every simulator, so the
 * bus cycle itself stays on the SystemVerilog side. */
static uint32_t bus(int op, uint32_t offset, uint32_t data, uint32_t *resp) {
  pending_op = op;
  pending_offset = offset;
  pending_data = data;
  swapcontext(&software_context, &simulator_context);
  if (resp) *resp = reply_resp;
  return reply_data;
}

static void reg_write(uint32_t offset, uint32_t value) {
  uint32_t resp;
  bus(OP_WRITE, offset, value, &resp);
  if (resp != 0) {
    printf("software: write 0x%03x got resp %u\n", offset, resp);
    failures++;
  }
}

static uint32_t reg_read(uint32_t offset) {
  uint32_t resp;
  uint32_t value = bus(OP_READ, offset, 0, &resp);
  if (resp != 0) {
    printf("software: read 0x%03x got resp %u\n", offset, resp);
    failures++;
  }
  return value;
}

static void expect(const char *name, uint32_t offset, uint32_t mask, uint32_t value) {
  uint32_t observed = reg_read(offset);
  if ((observed & mask) != (value & mask)) {
    printf("software: %s (0x%03x) reads 0x%08x, expected 0x%08x under 0x%08x\n", name, offset,
           observed, value, mask);
    failures++;
  }
}

static void expect_slverr(uint32_t offset) {
  uint32_t resp;
  bus(OP_READ, offset, 0, &resp);
  if (resp != 2) {
    printf("software: read of unmapped 0x%03x got resp %u\n", offset, resp);
    failures++;
  }
  bus(OP_WRITE, offset, 0xFFFFFFFFu, &resp);
  if (resp != 2) {
    printf("software: write of unmapped 0x%03x got resp %u\n", offset, resp);
    failures++;
  }
}

/* READ-WRITE REGISTERS */
struct rw_register {
  const char *name;
  uint32_t offset;
  uint32_t mask;
  uint32_t reset;
};

static void check_rw(const struct rw_register *reg) {
  expect(reg->name, reg->offset, 0xFFFFFFFFu, reg->reset);
  reg_write(reg->offset, 0xFFFFFFFFu);
  expect(reg->name, reg->offset, 0xFFFFFFFFu, reg->mask);
  reg_write(reg->offset, 0x5A5A5A5Au);
  expect(reg->name, reg->offset, 0xFFFFFFFFu, 0x5A5A5A5Au & reg->mask);
  reg_write(reg->offset, reg->reset);
}

static void software_main(void) {
  const struct rw_register rw[] = {
      {"LLR_SCALE", CFEC_LLR_SCALE, CFEC_LLR_SCALE_FACTOR_MASK | CFEC_LLR_SCALE_SHIFT_MASK,
       CFEC_LLR_SCALE_RESET},
      {"STREAM_TIMEOUT", CFEC_STREAM_TIMEOUT, 0xFFFFFFFFu, 0},
      {"IRQ_ENABLE", CFEC_IRQ_ENABLE, CFEC_IRQ_MASK, 0},
      {"COAL_COUNT", CFEC_COAL_COUNT, CFEC_COAL_COUNT_MASK, CFEC_COAL_COUNT_RESET},
      {"COAL_TIMER", CFEC_COAL_TIMER, CFEC_COAL_TIMER_MASK, 0},
      {"DEC_BASE_LO", CFEC_DEC_BASE_LO, CFEC_RING_BASE_LO_MASK, 0},
      {"DEC_BASE_HI", CFEC_DEC_BASE_HI, CFEC_RING_BASE_HI_MASK, 0},
      {"BLIND_BASE_LO", CFEC_BLIND_BASE_LO, CFEC_RING_BASE_LO_MASK, 0},
      {"BLIND_BASE_HI", CFEC_BLIND_BASE_HI, CFEC_RING_BASE_HI_MASK, 0},
      {"ENC_BASE_LO", CFEC_ENC_BASE_LO, CFEC_RING_BASE_LO_MASK, 0},
      {"ENC_BASE_HI", CFEC_ENC_BASE_HI, CFEC_RING_BASE_HI_MASK, 0},
      {"CPL_BASE_LO", CFEC_CPL_BASE_LO, CFEC_RING_BASE_LO_MASK, 0},
      {"CPL_BASE_HI", CFEC_CPL_BASE_HI, CFEC_RING_BASE_HI_MASK, 0},
      {"DEC_PROD", CFEC_DEC_PROD, CFEC_RING_INDEX_MASK, 0},
      {"BLIND_PROD", CFEC_BLIND_PROD, CFEC_RING_INDEX_MASK, 0},
      {"ENC_PROD", CFEC_ENC_PROD, CFEC_RING_INDEX_MASK, 0},
      {"CPL_CONS", CFEC_CPL_CONS, CFEC_RING_INDEX_MASK, 0},
  };
  uint32_t cap;
  uint32_t ring;
  unsigned i;

  /* Identity and capabilities */
  expect("ID", CFEC_ID, 0xFFFFFFFFu, CFEC_ID_RESET);
  expect("ID magic", CFEC_ID, CFEC_ID_MAGIC_MASK, CFEC_FIELD(CFEC_ID_MAGIC, CFEC_ID_MAGIC));
  cap = reg_read(CFEC_CAP);
  if (!(cap & CFEC_CAP_DECODER) || !(cap & CFEC_CAP_BLIND) || !(cap & CFEC_CAP_SEGMENTATION) ||
      !(cap & CFEC_CAP_FAST_NODES) || !(cap & CFEC_CAP_TAIL) != !build_tail ||
      !(cap & CFEC_CAP_ENCODER) != !build_encoder ||
      CFEC_GET(CFEC_CAP_L, cap) != (uint32_t)build_l || CFEC_GET(CFEC_CAP_LOG2_N, cap) != 10 ||
      CFEC_GET(CFEC_CAP_LOG2_RING, cap) != CFEC_RING_SIZE_MAX) {
    printf("software: CAP 0x%08x does not match L=%d ENCODER=%d TAIL=%d\n", cap, build_l,
           build_encoder, build_tail);
    failures++;
  }

  /* Reset values of the rest */
  expect("CTRL", CFEC_CTRL, 0xFFFFFFFFu, 0);
  expect("STATUS", CFEC_STATUS, CFEC_STATUS_DEC_BUSY | CFEC_STATUS_ENC_BUSY | CFEC_STATUS_CPL_HALTED, 0);
  expect("IRQ_STATUS", CFEC_IRQ_STATUS, 0xFFFFFFFFu, 0);
  for (i = 0; i < 4; i++) expect("ERR_REC", CFEC_ERR_REC(i), 0xFFFFFFFFu, 0);
  expect("ERR_SLOT", CFEC_ERR_SLOT, 0xFFFFFFFFu, 0);
  expect("STAT_JOBS", CFEC_STAT_JOBS, 0xFFFFFFFFu, 0);
  expect("STAT_CRC_FAIL", CFEC_STAT_CRC_FAIL, 0xFFFFFFFFu, 0);
  expect("STAT_STREAM_DROP", CFEC_STAT_STREAM_DROP, 0xFFFFFFFFu, 0);
  expect("STAT_ERRORS", CFEC_STAT_ERRORS, 0xFFFFFFFFu, 0);
  for (ring = 0; ring < CFEC_RING_COUNT; ring++) {
    expect("SIZE", CFEC_RING_REG(ring, CFEC_RING_SIZE), 0xFFFFFFFFu, 0);
    expect("PROD", CFEC_RING_REG(ring, CFEC_RING_PROD), 0xFFFFFFFFu, 0);
    expect("CONS", CFEC_RING_REG(ring, CFEC_RING_CONS), 0xFFFFFFFFu, 0);
  }

  /* Read-write fields */
  for (i = 0; i < sizeof rw / sizeof rw[0]; i++) check_rw(&rw[i]);
  for (i = 0; i < CFEC_RNTI_ENTRIES; i++) {
    struct rw_register reg = {"RNTI", CFEC_RNTI(i), CFEC_RNTI_VALUE_MASK | CFEC_RNTI_ENABLE, 0};
    check_rw(&reg);
  }
  for (i = 0; i < CFEC_TAIL_ENTRIES; i++) {
    struct rw_register t = {"TAIL_T", CFEC_TAIL_T(i), CFEC_TAIL_T_MASK | CFEC_TAIL_FORKS_MASK, 0};
    struct rw_register s01 = {"TAIL_S01", CFEC_TAIL_S01(i), CFEC_TAIL_S_MASK, 0};
    struct rw_register s23 = {"TAIL_S23", CFEC_TAIL_S23(i), CFEC_TAIL_S_MASK, 0};
    struct rw_register s45 = {"TAIL_S45", CFEC_TAIL_S45(i), CFEC_TAIL_S_MASK, 0};
    struct rw_register s67 = {"TAIL_S67", CFEC_TAIL_S67(i), CFEC_TAIL_S_MASK, 0};
    check_rw(&t);
    check_rw(&s01);
    check_rw(&s23);
    check_rw(&s45);
    check_rw(&s67);
  }

  /* Ring size saturates at 12 */
  for (ring = 0; ring < CFEC_RING_COUNT; ring++) {
    reg_write(CFEC_RING_REG(ring, CFEC_RING_SIZE), CFEC_RING_SIZE_MASK);
    expect("SIZE", CFEC_RING_REG(ring, CFEC_RING_SIZE), 0xFFFFFFFFu, CFEC_RING_SIZE_MAX);
    reg_write(CFEC_RING_REG(ring, CFEC_RING_SIZE), 5);
    expect("SIZE", CFEC_RING_REG(ring, CFEC_RING_SIZE), 0xFFFFFFFFu, 5);
    reg_write(CFEC_RING_REG(ring, CFEC_RING_SIZE), 0);
  }

  /* Enables and the field layout of a descriptor word */
  reg_write(CFEC_CTRL, CFEC_CTRL_MASK);
  expect("CTRL", CFEC_CTRL, 0xFFFFFFFFu, CFEC_CTRL_MASK);
  reg_write(CFEC_CTRL, 0);
  if (CFEC_FIELD(CFEC_DESC_E, 432) != (432u << 16) || CFEC_GET(CFEC_CPL_METRIC, 0x03FF0000u) != 1023u ||
      CFEC_FIELD(CFEC_DESC_TAIL_IDX, 15) != 0xF0000000u || CFEC_FIELD(CFEC_TAIL_FORKS, 15) != 0xF000u ||
      CFEC_TAIL_S67(1) != 0x330u) {
    printf("software: field macros inconsistent\n");
    failures++;
  }

  /* Unmapped offsets */
  expect_slverr(0x018);
  expect_slverr(0x034);
  expect_slverr(0x054);
  expect_slverr(0x078);
  expect_slverr(0x114);
  expect_slverr(0x174);
  expect_slverr(0x220);
  expect_slverr(CFEC_TAIL_T(3) + 0x14);
  expect_slverr(CFEC_TAIL_T(15) + 0x1C);
  expect_slverr(0x500);
  expect_slverr(CFEC_REG_WINDOW - 4);
}

/* RETRY REGISTERS */
static void retry_main(void) {
  const uint32_t counters[] = {CFEC_STAT_RETRIES, CFEC_STAT_RETRY_OK};
  const char *names[] = {"STAT_RETRIES", "STAT_RETRY_OK"};
  uint32_t cap;
  unsigned i;

  cap = reg_read(CFEC_CAP);
  if (!(cap & CFEC_CAP_RETRY)) {
    printf("software: CAP 0x%08x without RETRY\n", cap);
    failures++;
  }

  /* Read-only counters, zero after reset */
  for (i = 0; i < 2; i++) {
    expect(names[i], counters[i], 0xFFFFFFFFu, 0);
    reg_write(counters[i], 0xFFFFFFFFu);
    expect(names[i], counters[i], 0xFFFFFFFFu, 0);
  }

  if (CFEC_FIELD(CFEC_DESC_RETRIES, CFEC_DESC_RETRIES_MAX) != 0x8000u ||
      CFEC_GET(CFEC_DESC_RETRIES, 0x0000F000u) != 15u || CFEC_GET(CFEC_CPL_ATTEMPT, 0x00000F00u) != 15u ||
      CFEC_FIELD(CFEC_CPL_ATTEMPT, 1) != 0x100u) {
    printf("software: retry field macros inconsistent\n");
    failures++;
  }

  expect_slverr(CFEC_STAT_RETRY_OK + 4);
  expect_slverr(CFEC_STAT_RETRY_OK + 8);
}

static void software_entry(void) {
  if (program == 1) retry_main();
  else software_main();
  bus(OP_DONE, 0, 0, NULL);
}

/* DPI ENTRY POINTS */
#ifdef __cplusplus
extern "C" {
#endif

void cfec_sw_start(int l, int encoder, int tail, int which) {
  program = which;
  build_l = l;
  build_encoder = encoder;
  build_tail = tail;
  failures = 0;
  if (!stack) stack = (char *)malloc(STACK_BYTES);
  getcontext(&software_context);
  software_context.uc_stack.ss_sp = stack;
  software_context.uc_stack.ss_size = STACK_BYTES;
  software_context.uc_link = &simulator_context;
  makecontext(&software_context, software_entry, 0);
  pending_op = OP_DONE;
  swapcontext(&simulator_context, &software_context);
  request_ready = 1;
}

/* Returns the next access; the previous one's result comes in. */
int cfec_sw_step(int read_data, int resp, int *op, int *offset, int *data) {
  if (!request_ready && pending_op != OP_DONE) {
    reply_data = (uint32_t)read_data;
    reply_resp = (uint32_t)resp;
    swapcontext(&simulator_context, &software_context);
  }
  request_ready = 0;
  *op = pending_op;
  *offset = (int)pending_offset;
  *data = (int)pending_data;
  return pending_op != OP_DONE;
}

int cfec_sw_failures(void) { return failures; }

#ifdef __cplusplus
}
#endif
