#include <cstdint>
#include <cstring>

#include "../../../rtl/mkc_iocu_regs.h"

namespace {

enum { ACCESS_RO = 1, ACCESS_RW = 2, ACCESS_WO = 3 };
enum { REPEAT_NONE = 0, REPEAT_ERR_TYPE = 1, REPEAT_STREAM = 2 };

struct reg_entry {
  const char *name;
  uint32_t (*offset)(uint32_t index);
  int repeat;
  int access;
  int has_reset;
  uint32_t reset;
  uint32_t writable;
};

struct field_entry {
  const char *reg;
  const char *field;
  uint32_t mask;
  uint32_t shift;
};

struct const_entry {
  const char *name;
  uint32_t value;
};

#define SINGLE(reg) [](uint32_t) -> uint32_t { return MKC_IOCU_##reg; }
#define INDEXED(reg) [](uint32_t index) -> uint32_t { return MKC_IOCU_##reg(index); }

const reg_entry regs[] = {
  {"ID", SINGLE(ID), REPEAT_NONE, ACCESS_RO, 1, MKC_IOCU_ID_VALUE, 0},
  {"PARAM0", SINGLE(PARAM0), REPEAT_NONE, ACCESS_RO, 0, 0, 0},
  {"PARAM1", SINGLE(PARAM1), REPEAT_NONE, ACCESS_RO, 0, 0, 0},
  {"INT_STATUS", SINGLE(INT_STATUS), REPEAT_NONE, ACCESS_RO, 0, 0, 0},
  {"INT_MASK", SINGLE(INT_MASK), REPEAT_NONE, ACCESS_RW, 1, MKC_IOCU_INT_MASK_RESET,
   MKC_IOCU_INT_MASK_WRITABLE},
  {"INT_CLEAR", SINGLE(INT_CLEAR), REPEAT_NONE, ACCESS_WO, 0, 0, 0},
  {"LOG_STATUS", SINGLE(LOG_STATUS), REPEAT_NONE, ACCESS_RO, 0, 0, 0},
  {"LOG_HEAD0", SINGLE(LOG_HEAD0), REPEAT_NONE, ACCESS_RO, 0, 0, 0},
  {"LOG_HEAD1", SINGLE(LOG_HEAD1), REPEAT_NONE, ACCESS_RO, 0, 0, 0},
  {"LOG_HEAD2", SINGLE(LOG_HEAD2), REPEAT_NONE, ACCESS_RO, 0, 0, 0},
  {"LOG_POP", SINGLE(LOG_POP), REPEAT_NONE, ACCESS_WO, 0, 0, 0},
  {"LOG_OVERFLOW", SINGLE(LOG_OVERFLOW), REPEAT_NONE, ACCESS_RO, 0, 0, 0},
  {"COUNTER", INDEXED(COUNTER), REPEAT_ERR_TYPE, ACCESS_RO, 0, 0, 0},
  {"S_CTRL", INDEXED(S_CTRL), REPEAT_STREAM, ACCESS_RW, 1, MKC_IOCU_S_CTRL_RESET, MKC_IOCU_S_CTRL_LATE_B_MASK},
  {"S_TIMEOUT", INDEXED(S_TIMEOUT), REPEAT_STREAM, ACCESS_RW, 1, MKC_IOCU_S_TIMEOUT_RESET,
   MKC_IOCU_S_TIMEOUT_TICKS_MASK},
  {"S_STATUS", INDEXED(S_STATUS), REPEAT_STREAM, ACCESS_RO, 0, 0, 0},
  {"S_ERR_COUNT", INDEXED(S_ERR_COUNT), REPEAT_STREAM, ACCESS_RO, 0, 0, 0},
  {"S_CMD", INDEXED(S_CMD), REPEAT_STREAM, ACCESS_WO, 0, 0, 0},
};

#define FIELD(reg, field) \
  { #reg, #field, MKC_IOCU_##reg##_##field##_MASK, MKC_IOCU_##reg##_##field##_SHIFT }

const field_entry fields[] = {
  FIELD(PARAM0, NUM_WR_TRACKERS),
  FIELD(PARAM0, NUM_RD_TRACKERS),
  FIELD(PARAM0, NUM_STREAMS),
  FIELD(PARAM0, NUM_SLICES),
  FIELD(PARAM1, DATA_WIDTH),
  FIELD(PARAM1, ADDR_WIDTH),
  FIELD(PARAM1, ID_WIDTH),
  FIELD(LOG_STATUS, VALID),
  FIELD(LOG_STATUS, LEVEL),
  FIELD(LOG_HEAD0, TYPE),
  FIELD(LOG_HEAD0, STREAM),
  FIELD(LOG_HEAD0, TAG_VALID),
  FIELD(LOG_HEAD0, TAG),
  FIELD(LOG_HEAD2, LINE_HIGH),
  FIELD(S_CTRL, LATE_B),
  FIELD(S_TIMEOUT, TICKS),
  FIELD(S_STATUS, STATE),
  FIELD(S_STATUS, IDLE),
  FIELD(S_STATUS, ERR_COUNT),
  FIELD(S_ERR_COUNT, COUNT),
};

#define CONSTANT(name) { #name, MKC_IOCU_##name }

const const_entry constants[] = {
  CONSTANT(ERR_WR_CMP_DATA),
  CONSTANT(ERR_WR_CMP_NONDATA),
  CONSTANT(ERR_WR_TIMEOUT),
  CONSTANT(ERR_WBUF_DED),
  CONSTANT(ERR_RD_DATA),
  CONSTANT(ERR_RD_POISON),
  CONSTANT(ERR_RBUF_DED),
  CONSTANT(ERR_RD_TIMEOUT),
  CONSTANT(ERR_PROTOCOL),
  CONSTANT(ERR_STREAM_RANGE),
  CONSTANT(EVT_WBUF_SEC),
  CONSTANT(EVT_RBUF_SEC),
  CONSTANT(EVT_DEV_POISON),
  CONSTANT(NUM_ERR_TYPES),
  CONSTANT(INT_LOG_OVERFLOW),
  CONSTANT(INT_ALL),
  CONSTANT(INT_MASK_WRITABLE),
  CONSTANT(STATE_NORMAL),
  CONSTANT(STATE_CONTAINED),
  CONSTANT(STATE_DRAINING),
  CONSTANT(S_CMD_DRAIN),
  CONSTANT(S_CMD_REENABLE),
  CONSTANT(STREAM_BASE),
  CONSTANT(STREAM_STRIDE),
  CONSTANT(COUNTER_BASE),
};

}  // namespace

// DPI ACCESS
extern "C" int hdr_reg_count() { return sizeof(regs) / sizeof(regs[0]); }

extern "C" const char *hdr_reg_name(int i) { return regs[i].name; }

extern "C" int hdr_reg_offset(int i, int index) {
  return static_cast<int>(regs[i].offset(static_cast<uint32_t>(index)));
}

extern "C" int hdr_reg_repeat(int i) { return regs[i].repeat; }

extern "C" int hdr_reg_access(int i) { return regs[i].access; }

extern "C" int hdr_reg_has_reset(int i) { return regs[i].has_reset; }

extern "C" int hdr_reg_reset(int i) { return static_cast<int>(regs[i].reset); }

extern "C" int hdr_reg_writable(int i) { return static_cast<int>(regs[i].writable); }

extern "C" int hdr_field(const char *reg, const char *field, int *mask, int *shift) {
  for (const field_entry &entry : fields) {
    if (std::strcmp(entry.reg, reg) == 0 && std::strcmp(entry.field, field) == 0) {
      *mask = static_cast<int>(entry.mask);
      *shift = static_cast<int>(entry.shift);
      return 1;
    }
  }
  return 0;
}

extern "C" int hdr_reg_field_mask(const char *reg) {
  uint32_t mask = 0;
  for (const field_entry &entry : fields) {
    if (std::strcmp(entry.reg, reg) == 0) {
      mask |= entry.mask;
    }
  }
  return static_cast<int>(mask);
}

extern "C" int hdr_constant(const char *name, int *value) {
  for (const const_entry &entry : constants) {
    if (std::strcmp(entry.name, name) == 0) {
      *value = static_cast<int>(entry.value);
      return 1;
    }
  }
  return 0;
}

extern "C" int hdr_int_err(int type) { return static_cast<int>(MKC_IOCU_INT_ERR(static_cast<uint32_t>(type))); }

extern "C" int hdr_field_get_head0_tag(int value) {
  return static_cast<int>(MKC_IOCU_FIELD_GET(MKC_IOCU_LOG_HEAD0, TAG, static_cast<uint32_t>(value)));
}

extern "C" int hdr_field_prep_timeout(int value) {
  return static_cast<int>(MKC_IOCU_FIELD_PREP(MKC_IOCU_S_TIMEOUT, TICKS, static_cast<uint32_t>(value)));
}
