#include <cstdint>
#include <cstdio>
#include <vector>

#include "rpa_model.h"
#include "svdpi.h"

extern "C" {
void tb_mem_write32(long long addr, int value);
int tb_mem_read32(long long addr);
int tb_job_register(int port, const svBitVecVal *regs);
void tb_job_inject_read(int id, int category, int index, int resp, int later);
int tb_port_ar(int port, long long addr, int beats, int *job_id, int *resp);
void tb_port_reset(int port);
}

namespace {

constexpr int Port = 0;
constexpr int CatQuery = 1;
constexpr int RespSlverr = 2;
constexpr uint32_t HeadDim = 128;
constexpr uint32_t PageStride = 16 * HeadDim;
constexpr uint64_t JobRegion = 0x10'0000;
constexpr uint64_t TableBytes = 0x1000;

struct TestJob {
  int id = 0;
  uint64_t base = 0;
  uint64_t table = 0;
  std::vector<rpa::Burst> reads;  // model issue order
  size_t next = 0;
};

uint64_t next_region = 0x1'0000'0000;
int failures = 0;

// FP8, d = 128, G = 1 normalized job; a job sharing a block table passes its address, and a
// piece of a split sequence passes the region of the piece before it
TestJob make_job(uint32_t tok_begin, uint32_t tok_end, uint64_t shared_table = 0, uint32_t op = 0,
                 uint64_t shared_base = 0) {
  uint64_t base = shared_base != 0 ? shared_base : next_region;
  if (shared_base == 0) next_region += JobRegion;
  TestJob job;
  job.base = base;
  job.table = shared_table != 0 ? shared_table : base;
  if (shared_table == 0)
    for (uint32_t page = 0; page * 16 < tok_end; ++page)
      tb_mem_write32(static_cast<long long>(job.table + 4 * page), static_cast<int>(page + 1));

  uint64_t k_base = base + 0x1'0000;
  uint64_t v_base = base + 0x4'0000;
  uint64_t q_addr = base + 0x8'0000;
  uint64_t out_addr = base + 0x9'0000;
  svBitVecVal regs[21] = {};
  regs[0] = op | (HeadDim << 8) | (1u << 16);
  regs[1] = tok_begin;
  regs[2] = tok_end;
  regs[4] = static_cast<uint32_t>(job.table);
  regs[5] = static_cast<uint32_t>(job.table >> 32);
  regs[6] = static_cast<uint32_t>(k_base);
  regs[7] = static_cast<uint32_t>(k_base >> 32);
  regs[8] = static_cast<uint32_t>(v_base);
  regs[9] = static_cast<uint32_t>(v_base >> 32);
  regs[10] = PageStride;
  regs[11] = 0x3F80'0000;
  regs[12] = 0x3F80'0000;
  regs[13] = static_cast<uint32_t>(q_addr);
  regs[14] = static_cast<uint32_t>(q_addr >> 32);
  regs[15] = static_cast<uint32_t>(out_addr);
  regs[16] = static_cast<uint32_t>(out_addr >> 32);
  job.id = tb_job_register(Port, regs);

  rpa::Descriptor desc;
  desc.cfg = regs[0];
  desc.tok_begin = tok_begin;
  desc.tok_end = tok_end;
  desc.bt_addr = job.table;
  desc.k_base = k_base;
  desc.v_base = v_base;
  desc.page_stride = PageStride;
  desc.k_scale = regs[11];
  desc.v_scale = regs[12];
  desc.q_addr = q_addr;
  desc.out_addr = out_addr;
  auto reader = [](uint64_t addr, uint8_t *dst, size_t len) {
    for (size_t i = 0; i < len; ++i)
      dst[i] = static_cast<uint8_t>(tb_mem_read32(static_cast<long long>(addr + i)));
  };
  if (rpa::descriptor_ok(desc)) job.reads = rpa::run_job(desc, reader).reads;
  return job;
}

bool is_table(const TestJob &job, size_t index) {
  return job.reads[index].addr - job.table < TableBytes;
}

// BURST ISSUE
bool offer(const rpa::Burst &burst, int *resp = nullptr) {
  int id = 0;
  int response = 0;
  bool taken = tb_port_ar(Port, static_cast<long long>(burst.addr), static_cast<int>(burst.beats), &id,
                          &response) == 0;
  if (resp != nullptr) *resp = response;
  return taken;
}

void expect(bool taken, bool wanted, const char *scenario, const char *what) {
  if (taken == wanted) return;
  ++failures;
  printf("FAIL %s: %s was %s\n", scenario, what, taken ? "accepted" : "refused");
}

void issue(TestJob &job, const char *scenario, const char *what) {
  expect(offer(job.reads[job.next]), true, scenario, what);
  ++job.next;
}

void issue_rest(TestJob &job, const char *scenario, const char *what) {
  while (job.next < job.reads.size()) issue(job, scenario, what);
}

// first burst from the job's cursor on that is (or is not) a table block
size_t find(const TestJob &job, bool table) {
  for (size_t i = job.next; i < job.reads.size(); ++i)
    if (is_table(job, i) == table) return i;
  return job.reads.size();
}

void start(const char *scenario) {
  tb_port_reset(Port);
  printf("scenario %s\n", scenario);
}

// SCENARIOS
void in_order() {
  const char *name = "in_order";
  start(name);
  TestJob first = make_job(0, 40);
  TestJob second = make_job(0, 40);
  issue_rest(first, name, "read of the first job");
  issue_rest(second, name, "read of the second job");
}

void table_ahead() {
  const char *name = "table_ahead";
  start(name);
  TestJob first = make_job(0, 40);
  TestJob second = make_job(0, 40);
  issue(first, name, "first table block");
  issue(first, name, "first query");
  issue(second, name, "table block of the next job ahead of the pages");
  expect(offer(second.reads[second.next]), false, name, "query of the next job ahead of the pages");
  issue_rest(first, name, "page read behind the next job's table block");
  issue_rest(second, name, "rest of the next job");
}

void table_ahead_of_table() {
  const char *name = "table_ahead_of_table";
  start(name);
  TestJob first = make_job(1000, 1100);
  TestJob second = make_job(0, 40);
  expect(offer(second.reads[0]), false, name, "next job's table block before any read of the first");
  issue(first, name, "first table block");
  issue(first, name, "first query");
  issue(first, name, "first page read");
  expect(offer(second.reads[0]), false, name, "next job's table block before the first's last one");
  size_t last_table = find(first, true);
  while (first.next <= last_table) issue(first, name, "read up to the last table block");
  issue(second, name, "next job's table block after the first's last one");
  issue_rest(first, name, "rest of the first job");
  issue_rest(second, name, "rest of the next job");
}

void two_ahead() {
  const char *name = "two_ahead";
  start(name);
  TestJob first = make_job(0, 40);
  TestJob second = make_job(0, 40);
  TestJob third = make_job(0, 40);
  issue(first, name, "first table block");
  issue(second, name, "second job's table block");
  expect(offer(third.reads[0]), false, name, "table block two jobs ahead");
  issue_rest(first, name, "rest of the first job");
  issue(third, name, "third job's table block once the second is oldest");
  expect(offer(third.reads[third.next]), false, name, "query of the third job");
  issue_rest(second, name, "rest of the second job");
  issue_rest(third, name, "rest of the third job");
}

void behind_descriptor_error() {
  const char *name = "behind_descriptor_error";
  start(name);
  TestJob first = make_job(0, 40);
  TestJob bad = make_job(0, 40, 0, 3);
  TestJob third = make_job(0, 40);
  issue(first, name, "first table block");
  issue(third, name, "table block of the job behind a descriptor error");
  expect(offer(third.reads[third.next]), false, name, "query of the job behind a descriptor error");
  issue_rest(first, name, "rest of the first job");
  issue_rest(third, name, "job behind the descriptor error");
}

void shared_table() {
  const char *name = "shared_table";
  start(name);
  TestJob first = make_job(0, 40);
  TestJob second = make_job(0, 40, first.table);
  issue(first, name, "first table block");
  issue(second, name, "same table block for the next job");
  issue_rest(first, name, "rest of the first job");
  issue_rest(second, name, "rest of the next job");
}

void after_read_error() {
  const char *name = "after_read_error";
  start(name);
  TestJob first = make_job(0, 40);
  TestJob second = make_job(0, 40);
  tb_job_inject_read(first.id, CatQuery, 0, RespSlverr, 0);
  issue(first, name, "first table block");
  int resp = 0;
  expect(offer(first.reads[first.next], &resp), true, name, "query that fails");
  ++first.next;
  if (resp != RespSlverr) {
    ++failures;
    printf("FAIL %s: injected query response %d\n", name, resp);
  }
  issue(first, name, "page read after the failed query");
  issue_rest(second, name, "next job while the failed job drops its reads");
  expect(offer(first.reads[first.next]), false, name, "failed job's read after the next job's");
}

// The job behind a descriptor error reads its table block ahead while the
// failed job in front still issues its pages.
void table_ahead_behind_failed_job() {
  const char *name = "table_ahead_behind_failed_job";
  start(name);
  TestJob first = make_job(0, 40);
  TestJob bad = make_job(0, 40, 0, 3);
  TestJob third = make_job(0, 40);
  tb_job_inject_read(first.id, CatQuery, 0, RespSlverr, 0);
  issue(first, name, "first table block");
  issue(first, name, "query that fails");
  issue(third, name, "table block of the job behind the descriptor error");
  issue(first, name, "page read of the failed job after that table block");
  issue(third, name, "query of the job behind the descriptor error");
  expect(offer(first.reads[first.next]), false, name, "failed job's read after the later query");
}

// Rows 2 and 3 share a burst, so the failed piece still lists the burst that
// the next piece reads.
void shared_burst_after_read_error() {
  const char *name = "shared_burst_after_read_error";
  start(name);
  TestJob first = make_job(0, 3);
  TestJob second = make_job(3, 6, 0, 0, first.base);
  tb_job_inject_read(first.id, CatQuery, 0, RespSlverr, 0);
  issue(first, name, "first table block");
  int resp = 0;
  expect(offer(first.reads[first.next], &resp), true, name, "query that fails");
  ++first.next;
  if (resp != RespSlverr) {
    ++failures;
    printf("FAIL %s: injected query response %d\n", name, resp);
  }
  issue(first, name, "page read after the failed query");
  issue_rest(second, name, "next piece, shared burst included");
  expect(offer(first.reads[first.next]), false, name, "failed piece's read after the next piece's");
}

}  // namespace

int main() {
  in_order();
  table_ahead();
  table_ahead_of_table();
  two_ahead();
  behind_descriptor_error();
  table_ahead_behind_failed_job();
  shared_table();
  after_read_error();
  shared_burst_after_read_error();
  printf("%s: %d failed checks\n", failures == 0 ? "PASSED" : "FAILED", failures);
  return failures == 0 ? 0 : 1;
}
