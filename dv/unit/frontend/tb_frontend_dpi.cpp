#include <cstdint>

#include "rpa_model.h"
#include "rpa_regs.h"
#include "svdpi.h"

namespace {

struct HeaderValue {
  const char *name;
  uint32_t value;
};

const HeaderValue kHeaderValues[] = {
    {"ID", RPA_ID},
    {"QUEUE", RPA_QUEUE},
    {"DOORBELL", RPA_DOORBELL},
    {"RETIRE", RPA_RETIRE},
    {"IRQ_STATUS", RPA_IRQ_STATUS},
    {"IRQ_ENABLE", RPA_IRQ_ENABLE},
    {"REFUSED", RPA_REFUSED},
    {"CNT_CYCLES", RPA_CNT_CYCLES},
    {"CNT_RBEATS", RPA_CNT_RBEATS},
    {"CNT_SCORE", RPA_CNT_SCORE},
    {"CNT_CLEAR", RPA_CNT_CLEAR},
    {"JOB_STATUS0", RPA_JOB_STATUS(0)},
    {"JOB_STATUS15", RPA_JOB_STATUS(15)},
    {"CFG", RPA_CFG},
    {"TOK_BEGIN", RPA_TOK_BEGIN},
    {"TOK_END", RPA_TOK_END},
    {"WIN_BEGIN", RPA_WIN_BEGIN},
    {"BT_ADDR_LO", RPA_BT_ADDR_LO},
    {"BT_ADDR_HI", RPA_BT_ADDR_HI},
    {"K_BASE_LO", RPA_K_BASE_LO},
    {"K_BASE_HI", RPA_K_BASE_HI},
    {"V_BASE_LO", RPA_V_BASE_LO},
    {"V_BASE_HI", RPA_V_BASE_HI},
    {"PAGE_STRIDE", RPA_PAGE_STRIDE},
    {"K_SCALE", RPA_K_SCALE},
    {"V_SCALE", RPA_V_SCALE},
    {"Q_ADDR_LO", RPA_Q_ADDR_LO},
    {"Q_ADDR_HI", RPA_Q_ADDR_HI},
    {"OUT_ADDR_LO", RPA_OUT_ADDR_LO},
    {"OUT_ADDR_HI", RPA_OUT_ADDR_HI},
    {"PART_ADDR_LO", RPA_PART_ADDR_LO},
    {"PART_ADDR_HI", RPA_PART_ADDR_HI},
    {"PART_COUNT", RPA_PART_COUNT},
    {"PART_STRIDE", RPA_PART_STRIDE},
    {"ID_VALUE", RPA_ID_VALUE},
    {"QUEUE_FULL", RPA_QUEUE_FULL},
    {"QUEUE_HEAD_SHIFT", RPA_QUEUE_HEAD_SHIFT},
    {"QUEUE_TAIL_SHIFT", RPA_QUEUE_TAIL_SHIFT},
    {"IRQ_DONE_OK", RPA_IRQ_DONE_OK},
    {"IRQ_DONE_ERROR", RPA_IRQ_DONE_ERROR},
    {"CFG_EXAMPLE", RPA_CFG_VALUE(RPA_OP_MERGE, RPA_FMT_BF16, 128, 8, 1)},
    {"JOB_ERROR_SHIFT", RPA_JOB_ERROR_SHIFT},
    {"JOB_NAN", RPA_JOB_NAN},
    {"STATE_DONE", RPA_STATE_DONE},
    {"ERROR_WRITE", RPA_ERROR_WRITE},
};

constexpr int kHeaderCount = sizeof(kHeaderValues) / sizeof(kHeaderValues[0]);

}  // namespace

extern "C" {

int tb_descriptor_ok(unsigned int cfg, unsigned int tok_begin, unsigned int tok_end, unsigned int win_begin,
                     unsigned long long bt_addr, unsigned long long k_base, unsigned long long v_base,
                     unsigned int page_stride, unsigned long long q_addr, unsigned long long out_addr,
                     unsigned long long part_addr, unsigned int part_count, unsigned int part_stride) {
  rpa::Descriptor desc;
  desc.cfg = cfg;
  desc.tok_begin = tok_begin;
  desc.tok_end = tok_end;
  desc.win_begin = win_begin;
  desc.bt_addr = bt_addr;
  desc.k_base = k_base;
  desc.v_base = v_base;
  desc.page_stride = page_stride;
  desc.q_addr = q_addr;
  desc.out_addr = out_addr;
  desc.part_addr = part_addr;
  desc.part_count = part_count;
  desc.part_stride = part_stride;
  return rpa::descriptor_ok(desc) ? 1 : 0;
}

int tb_header_count() { return kHeaderCount; }

const char *tb_header_name(int index) { return kHeaderValues[index].name; }

unsigned int tb_header_value(int index) { return kHeaderValues[index].value; }
}
