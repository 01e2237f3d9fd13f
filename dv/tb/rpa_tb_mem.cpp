#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "rpa_model.h"
#include "svdpi.h"

namespace {

// MEMORY STORE

constexpr uint64_t AddrMask = (uint64_t{1} << 40) - 1;
constexpr uint64_t StorePageBytes = 4096;
constexpr int NumPorts = 2;
constexpr int NumDescRegs = 21;
constexpr int MaxReports = 8;

uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

// Bytes never written read as an address hash, so a missed write or a wrong
// address rarely reads back a plausible value.
class Store {
 public:
  uint8_t read(uint64_t addr) const {
    addr &= AddrMask;
    auto it = pages_.find(addr / StorePageBytes);
    if (it == pages_.end()) return static_cast<uint8_t>(mix(addr));
    return it->second[addr % StorePageBytes];
  }

  void write(uint64_t addr, uint8_t value) {
    addr &= AddrMask;
    auto &page = pages_[addr / StorePageBytes];
    if (page.empty()) {
      page.resize(StorePageBytes);
      uint64_t base = addr - addr % StorePageBytes;
      for (uint64_t i = 0; i < StorePageBytes; ++i) page[i] = static_cast<uint8_t>(mix(base + i));
    }
    page[addr % StorePageBytes] = value;
  }

  void read_block(uint64_t addr, uint8_t *dst, size_t len) const {
    for (size_t i = 0; i < len; ++i) dst[i] = read(addr + i);
  }

 private:
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages_;
};

Store store;

// JOB TRACKING

enum Category { CatTable = 0, CatQuery = 1, CatKv = 2, CatPartial = 3, NumCategories = 4 };
const char *const CategoryNames[NumCategories] = {"table", "query", "kv", "partial"};

struct ExpectedBurst {
  uint64_t addr;
  uint32_t beats;
  int category;
  int index;          // position within its category
  int tables_before;  // table bursts the model lists ahead of it
};

struct Job {
  int id = 0;
  int port = 0;
  rpa::Descriptor desc;
  bool desc_ok = true;
  std::vector<ExpectedBurst> bursts;
  std::array<std::vector<int>, NumCategories> by_category;
  std::array<size_t, NumCategories> next{};
  int tables_read = 0;
  bool tables_closed = false;  // a later job read a table block past this one
  bool reads_closed = false;   // a later job read past this one
  int reads_issued = 0;
  int outstanding = 0;
  int beats_expected = 0;

  int read_inject_category = -1;
  int read_inject_index = 0;
  int read_inject_resp = 0;
  bool read_inject_later = false;  // fail every burst after the first one too
  int read_inject_beat = -1;         // the one failing beat of the error burst, -1 for all
  int read_inject_outstanding = -1;  // port bursts in flight when the error burst was taken
  int read_inject_owed_ahead = -1;   // bursts that earlier jobs still owed then
  bool read_failed = false;

  int write_inject_index = -1;
  int write_inject_resp = 0;
  bool write_inject_last = false;  // fail the burst that ends the output
  bool write_failed = false;
  int write_bursts = 0;
  int write_acked = 0;
  uint64_t write_cursor = 0;

  uint64_t out_addr = 0;
  std::vector<uint8_t> written;

  bool evaluated = false;
  rpa::JobResult result;
};

std::map<int, Job> jobs;
std::array<std::deque<int>, NumPorts> port_jobs;
std::array<int, NumPorts> port_outstanding{};
std::array<int, NumPorts> port_error_beat{-1, -1};  // of the last accepted AR
int next_job_id = 1;

bool in_region(uint64_t addr, uint64_t base, uint64_t len) {
  return ((addr - base) & AddrMask) < len;
}

rpa::Descriptor unpack_regs(const svBitVecVal *regs) {
  uint32_t r[NumDescRegs];
  for (int i = 0; i < NumDescRegs; ++i) r[i] = regs[i];
  auto wide = [&](int lo) { return uint64_t{r[lo]} | (uint64_t{r[lo + 1] & 0xffu} << 32); };
  rpa::Descriptor d;
  d.cfg = r[0] & 0x010FFF33u;
  d.tok_begin = r[1];
  d.tok_end = r[2];
  d.win_begin = r[3];
  d.bt_addr = wide(4);
  d.k_base = wide(6);
  d.v_base = wide(8);
  d.page_stride = r[10];
  d.k_scale = r[11];
  d.v_scale = r[12];
  d.q_addr = wide(13);
  d.out_addr = wide(15);
  d.part_addr = wide(17);
  d.part_count = r[19] & 0x1fu;
  d.part_stride = r[20];
  return d;
}

rpa::MemRead store_reader() {
  return [](uint64_t addr, uint8_t *dst, size_t len) { store.read_block(addr, dst, len); };
}

int classify(const rpa::Descriptor &d, uint64_t addr) {
  if (d.op() == rpa::Op::Merge) return CatPartial;
  uint32_t first = d.tok_begin > d.win_begin ? d.tok_begin : d.win_begin;
  if (first < d.tok_end) {
    uint64_t table_base = (d.bt_addr + 4ull * (first / 16)) & AddrMask & ~uint64_t{255};
    uint64_t table_end = (d.bt_addr + 4ull * ((d.tok_end - 1) / 16) + 4) & AddrMask;
    uint64_t table_len = (((table_end - table_base) & AddrMask) + 255) & ~uint64_t{255};
    if (in_region(addr, table_base, table_len)) return CatTable;
  }
  uint64_t query_len = 2ull * d.heads() * d.head_dim();
  if (in_region(addr, d.q_addr, query_len)) return CatQuery;
  return CatKv;
}

Job *find_job(int id) {
  auto it = jobs.find(id);
  return it == jobs.end() ? nullptr : &it->second;
}

void describe(const Job &job, char *buf, size_t len) {
  const rpa::Descriptor &d = job.desc;
  snprintf(buf, len, "job %d (op %u fmt %u d %u G %u tokens %u..%u win %u)", job.id,
           d.cfg & 3u, d.fmt_field(), d.head_dim(), d.heads(), d.tok_begin, d.tok_end,
           d.win_begin);
}

// Earlier jobs of the port have returned every read and, if they write, have
// every output byte written and every write burst answered.
bool earlier_jobs_done(int port, int id) {
  for (int earlier : port_jobs[port]) {
    if (earlier == id) return true;
    const Job &job = jobs[earlier];
    if (job.outstanding != 0) return false;
    if (!job.desc_ok || job.read_failed) continue;
    for (uint8_t w : job.written)
      if (w == 0) return false;
    if (job.write_acked != job.write_bursts) return false;
  }
  return true;
}

bool owes(const Job &job, int category) {
  return job.next[category] < job.by_category[category].size();
}

bool owes_any(const Job &job) {
  for (int c = 0; c < NumCategories; ++c)
    if (owes(job, c)) return true;
  return false;
}

// Category whose next burst is this one, or -1
int next_match(const Job &job, uint64_t addr, int beats) {
  for (int c = 0; c < NumCategories; ++c) {
    if (!owes(job, c)) continue;
    const ExpectedBurst &e = job.bursts[job.by_category[c][job.next[c]]];
    if (e.addr == addr && e.beats == static_cast<uint32_t>(beats)) return c;
  }
  return -1;
}

void print_next(const Job &job) {
  for (int c = 0; c < NumCategories; ++c)
    if (owes(job, c)) {
      const ExpectedBurst &e = job.bursts[job.by_category[c][job.next[c]]];
      printf("  next %s burst %d: 0x%010" PRIx64 " x%u\n", CategoryNames[c], e.index, e.addr, e.beats);
    }
}

}  // namespace

// STORE ACCESS

extern "C" void tb_mem_write8(long long addr, int value) {
  store.write(static_cast<uint64_t>(addr), static_cast<uint8_t>(value));
}

extern "C" void tb_mem_write32(long long addr, int value) {
  for (int i = 0; i < 4; ++i)
    store.write(static_cast<uint64_t>(addr) + i, static_cast<uint8_t>(static_cast<uint32_t>(value) >> (8 * i)));
}

extern "C" int tb_mem_read32(long long addr) {
  uint32_t value = 0;
  for (int i = 0; i < 4; ++i) value |= uint32_t{store.read(static_cast<uint64_t>(addr) + i)} << (8 * i);
  return static_cast<int>(value);
}

extern "C" void tb_mem_read_beat(long long addr, svBitVecVal *data) {
  for (int w = 0; w < 8; ++w) {
    uint32_t word = 0;
    for (int b = 0; b < 4; ++b) word |= uint32_t{store.read(static_cast<uint64_t>(addr) + 4 * w + b)} << (8 * b);
    data[w] = word;
  }
}

extern "C" void tb_mem_fill_bytes(long long addr, int count, int seed) {
  std::mt19937_64 rng(static_cast<uint64_t>(static_cast<uint32_t>(seed)));
  for (int i = 0; i < count; ++i) store.write(static_cast<uint64_t>(addr) + i, static_cast<uint8_t>(rng()));
}

// Normal elements take an exponent field from exp_lo to exp_hi. sign_mode 0
// is random, 1 positive and 2 negative. special_mask picks the kinds that
// replace special_permille of the elements: 1 NaN, 2 infinity (BF16 only),
// 4 subnormal, 8 zero.
extern "C" void tb_mem_fill(long long addr, int count, int fmt, int exp_lo, int exp_hi, int sign_mode,
                            int special_permille, int special_mask, int seed) {
  std::mt19937_64 rng(static_cast<uint64_t>(static_cast<uint32_t>(seed)) * 0x100000001B3ull + 7);
  uint64_t cursor = static_cast<uint64_t>(addr);
  int kinds[4];
  int num_kinds = 0;
  for (int k = 0; k < 4; ++k)
    if ((special_mask >> k) & 1) {
      if (k == 1 && fmt == 0) continue;
      kinds[num_kinds++] = k;
    }
  for (int i = 0; i < count; ++i) {
    uint32_t sign;
    if (sign_mode == 1)
      sign = 0;
    else if (sign_mode == 2)
      sign = 1;
    else
      sign = static_cast<uint32_t>(rng() & 1);
    int kind = -1;
    if (num_kinds > 0 && static_cast<int>(rng() % 1000) < special_permille) kind = kinds[rng() % num_kinds];
    uint32_t span = static_cast<uint32_t>(exp_hi - exp_lo + 1);
    uint32_t field = static_cast<uint32_t>(exp_lo) + static_cast<uint32_t>(rng() % span);
    if (fmt == 0) {
      uint32_t frac = static_cast<uint32_t>(rng() & 7);
      if (field == 15 && frac == 7) frac = 6;
      uint32_t bits = (sign << 7) | (field << 3) | frac;
      if (kind == 0) bits = (sign << 7) | 0x7f;
      if (kind == 2) bits = (sign << 7) | (1 + static_cast<uint32_t>(rng() % 7));
      if (kind == 3) bits = sign << 7;
      store.write(cursor++, static_cast<uint8_t>(bits));
    } else {
      uint32_t frac = static_cast<uint32_t>(rng() & 0x7f);
      uint32_t bits = (sign << 15) | (field << 7) | frac;
      if (kind == 0) bits = (sign << 15) | 0x7f80 | (1 + static_cast<uint32_t>(rng() % 127));
      if (kind == 1) bits = (sign << 15) | 0x7f80;
      if (kind == 2) bits = (sign << 15) | (1 + static_cast<uint32_t>(rng() % 127));
      if (kind == 3) bits = sign << 15;
      store.write(cursor++, static_cast<uint8_t>(bits));
      store.write(cursor++, static_cast<uint8_t>(bits >> 8));
    }
  }
}

// JOB REGISTRATION

extern "C" int tb_job_register(int port, const svBitVecVal *regs) {
  Job job;
  job.id = next_job_id++;
  job.port = port;
  job.desc = unpack_regs(regs);
  job.desc_ok = rpa::descriptor_ok(job.desc);
  rpa::JobResult plan = rpa::run_job(job.desc, store_reader());
  if (job.desc_ok) {
    int tables = 0;
    for (const rpa::Burst &b : plan.reads) {
      ExpectedBurst e;
      e.addr = b.addr & AddrMask;
      e.beats = b.beats;
      e.category = classify(job.desc, e.addr);
      e.index = static_cast<int>(job.by_category[e.category].size());
      e.tables_before = tables;
      if (e.category == CatTable) ++tables;
      job.by_category[e.category].push_back(static_cast<int>(job.bursts.size()));
      job.bursts.push_back(e);
      job.beats_expected += static_cast<int>(b.beats);
    }
    job.out_addr = plan.out_addr & AddrMask;
    job.written.assign(plan.out_bytes.size(), 0);
  }
  int id = job.id;
  jobs[id] = std::move(job);
  port_jobs[port].push_back(id);
  return id;
}

extern "C" void tb_job_inject_read(int id, int category, int index, int resp, int later) {
  Job *job = find_job(id);
  if (job == nullptr) return;
  job->read_inject_category = category;
  job->read_inject_index = index;
  job->read_inject_resp = resp;
  job->read_inject_later = later != 0;
}

// Only one beat of the error burst answers with the error, the others OKAY.
extern "C" void tb_job_inject_read_beat(int id, int beat) {
  Job *job = find_job(id);
  if (job != nullptr) job->read_inject_beat = beat;
}

extern "C" void tb_job_inject_write(int id, int index, int resp) {
  Job *job = find_job(id);
  if (job == nullptr) return;
  job->write_inject_index = index;
  job->write_inject_resp = resp;
}

extern "C" void tb_job_inject_write_last(int id, int resp) {
  Job *job = find_job(id);
  if (job == nullptr) return;
  job->write_inject_last = true;
  job->write_inject_resp = resp;
}

extern "C" int tb_job_burst_count(int id, int category) {
  Job *job = find_job(id);
  return job == nullptr ? 0 : static_cast<int>(job->by_category[category].size());
}

extern "C" long long tb_job_burst_addr(int id, int category, int index) {
  Job *job = find_job(id);
  if (job == nullptr || index >= static_cast<int>(job->by_category[category].size())) return -1;
  return static_cast<long long>(job->bursts[job->by_category[category][index]].addr);
}

extern "C" int tb_job_burst_beats(int id, int category, int index) {
  Job *job = find_job(id);
  if (job == nullptr || index >= static_cast<int>(job->by_category[category].size())) return 0;
  return static_cast<int>(job->bursts[job->by_category[category][index]].beats);
}

extern "C" int tb_job_beats_expected(int id) {
  Job *job = find_job(id);
  return job == nullptr ? -1 : job->beats_expected;
}

extern "C" int tb_job_inject_outstanding(int id) {
  Job *job = find_job(id);
  return job == nullptr ? -1 : job->read_inject_outstanding;
}

extern "C" int tb_job_reads_issued(int id) {
  Job *job = find_job(id);
  return job == nullptr ? -1 : job->reads_issued;
}

extern "C" int tb_job_inject_owed_ahead(int id) {
  Job *job = find_job(id);
  return job == nullptr ? -1 : job->read_inject_owed_ahead;
}

// refused doorbell
extern "C" void tb_job_forget(int id) {
  Job *job = find_job(id);
  if (job == nullptr) return;
  auto &list = port_jobs[job->port];
  for (auto it = list.begin(); it != list.end(); ++it)
    if (*it == id) {
      list.erase(it);
      break;
    }
  jobs.erase(id);
}

// PORT EVENTS

// Matches an accepted AR against the jobs of the port in queue order. The
// oldest job that still owes reads may take any of its next bursts. The job
// right behind it may take only its next table block, and only once the
// oldest has issued every table block. Nothing else of a later job is taken.
//
// Bursts of a job whose read error has been issued may be dropped by the
// design, so such a job stops holding back the jobs behind it. Once a later
// job has read past it, the reads it skipped are closed and may not follow.
extern "C" int tb_port_ar(int port, long long addr_arg, int beats, int *job_id, int *resp) {
  uint64_t addr = static_cast<uint64_t>(addr_arg) & AddrMask;
  const std::deque<int> &queue = port_jobs[port];
  *job_id = 0;
  *resp = 0;
  port_error_beat[port] = -1;

  int oldest = -1;  // position of the oldest job that still owes reads
  int closed = -1;  // position of the first closed job that expects this burst
  for (int position = 0; position < static_cast<int>(queue.size()); ++position) {
    Job &job = jobs[queue[position]];
    int c = next_match(job, addr, beats);

    // Neighbouring pieces of a split sequence share pages, so a closed job may
    // still list the next burst of a later job. It is blamed only when no
    // later job takes the burst.
    bool closed_match = c >= 0 && (job.reads_closed || (c == CatTable && job.tables_closed));
    if (closed_match && closed < 0) closed = position;
    if (c < 0 || closed_match) {
      if (oldest < 0 && owes_any(job) && !job.read_failed) oldest = position;
      continue;
    }

    char text[160];
    describe(job, text, sizeof text);
    const ExpectedBurst &e = job.bursts[job.by_category[c][job.next[c]]];
    // A descriptor-error job reads nothing, so the job behind the oldest is
    // the next one in the queue that reads at all.
    bool next_reader = oldest >= 0 && position > oldest;
    for (int between = oldest + 1; next_reader && between < position; ++between)
      if (!jobs[queue[between]].bursts.empty()) next_reader = false;
    bool table_ahead = next_reader && c == CatTable && !owes(jobs[queue[oldest]], CatTable);
    if (oldest >= 0 && !table_ahead) {
      char ahead[160];
      describe(jobs[queue[oldest]], ahead, sizeof ahead);
      printf("ERROR port %d: %s burst 0x%010" PRIx64 " of a later job while an earlier job owes reads\n",
             port, CategoryNames[c], addr);
      printf("  burst of %s\n  owed by %s\n", text, ahead);
      print_next(jobs[queue[oldest]]);
      return 1;
    }
    if (job.reads_issued == 0 && job.desc.op() == rpa::Op::Merge && !earlier_jobs_done(port, job.id)) {
      printf("ERROR port %d: merge reads 0x%010" PRIx64 " before every earlier job is done\n", port, addr);
      printf("  %s\n", text);
      return 1;
    }
    if (c != CatTable && job.tables_read < e.tables_before) {
      printf("ERROR port %d: %s burst 0x%010" PRIx64 " read before %d table blocks (read %d)\n", port,
             CategoryNames[c], addr, e.tables_before, job.tables_read);
      printf("  %s\n", text);
      return 1;
    }

    // Earlier jobs may not read again, except the non-table reads of the job
    // that reads right ahead of a table block. That job may have failed, so it
    // is not always the oldest.
    int previous_reader = position - 1;
    while (previous_reader >= 0 && jobs[queue[previous_reader]].bursts.empty()) --previous_reader;
    for (int earlier = 0; earlier < position; ++earlier) {
      Job &passed = jobs[queue[earlier]];
      if (table_ahead ? earlier == oldest : (c == CatTable && earlier == previous_reader))
        passed.tables_closed = true;
      else
        passed.reads_closed = true;
    }

    ++job.next[c];
    if (c == CatTable) ++job.tables_read;
    ++job.reads_issued;
    ++job.outstanding;
    ++port_outstanding[port];
    *job_id = job.id;
    if (job.read_failed && job.read_inject_later) *resp = job.read_inject_resp;
    if (c == job.read_inject_category && e.index == job.read_inject_index) {
      *resp = job.read_inject_resp;
      port_error_beat[port] = job.read_inject_beat < static_cast<int>(e.beats) ? job.read_inject_beat : -1;
      job.read_failed = true;
      job.read_inject_outstanding = port_outstanding[port] - 1;
      job.read_inject_owed_ahead = 0;
      for (int earlier = 0; earlier < position; ++earlier) {
        const Job &ahead = jobs[queue[earlier]];
        if (ahead.read_failed) continue;
        for (int k = 0; k < NumCategories; ++k)
          job.read_inject_owed_ahead += static_cast<int>(ahead.by_category[k].size() - ahead.next[k]);
      }
    }
    return 0;
  }

  if (closed >= 0) {
    const Job &job = jobs[queue[closed]];
    char text[160];
    describe(job, text, sizeof text);
    printf("ERROR port %d: %s burst 0x%010" PRIx64 " after a later job has read past it\n", port,
           CategoryNames[next_match(job, addr, beats)], addr);
    printf("  %s\n", text);
    return 1;
  }

  if (oldest < 0) {
    printf("ERROR port %d: read burst 0x%010" PRIx64 " x%d belongs to no queued job\n", port, addr, beats);
    return 1;
  }
  char text[160];
  describe(jobs[queue[oldest]], text, sizeof text);
  printf("ERROR port %d: read burst 0x%010" PRIx64 " x%d is not the next expected burst of %s\n", port,
         addr, beats, text);
  print_next(jobs[queue[oldest]]);
  if (oldest + 1 < static_cast<int>(queue.size()) && !owes(jobs[queue[oldest]], CatTable)) {
    const Job &behind = jobs[queue[oldest + 1]];
    if (owes(behind, CatTable) && !behind.tables_closed) {
      const ExpectedBurst &e = behind.bursts[behind.by_category[CatTable][behind.next[CatTable]]];
      printf("  or table burst %d of job %d: 0x%010" PRIx64 " x%u\n", e.index, behind.id, e.addr, e.beats);
    }
  }
  return 1;
}

extern "C" void tb_port_rdone(int port, int id) {
  --port_outstanding[port];
  Job *job = find_job(id);
  if (job != nullptr) --job->outstanding;
}

extern "C" int tb_port_outstanding(int port) { return port_outstanding[port]; }

extern "C" int tb_port_ar_error_beat(int port) { return port_error_beat[port]; }

extern "C" int tb_job_reads_outstanding(int id) {
  Job *job = find_job(id);
  return job == nullptr ? -1 : job->outstanding;
}

extern "C" int tb_port_aw(int port, long long addr_arg, int beats, int *job_id, int *resp) {
  uint64_t addr = static_cast<uint64_t>(addr_arg) & AddrMask;
  uint64_t len = 32ull * static_cast<uint64_t>(beats);
  *job_id = 0;
  *resp = 0;
  for (int id : port_jobs[port]) {
    Job &job = jobs[id];
    char text[160];
    describe(job, text, sizeof text);
    bool writes = job.desc_ok && !job.read_failed;
    uint64_t out_len = job.written.size();
    bool inside = out_len > 0 && in_region(addr, job.out_addr, out_len) &&
                  ((addr - job.out_addr) & AddrMask) + len <= out_len;
    bool overlaps = out_len > 0 && (in_region(addr, job.out_addr, out_len) ||
                                    in_region(job.out_addr, addr, len));
    if (!writes) {
      if (overlaps) {
        printf("ERROR port %d: write 0x%010" PRIx64 " x%d into the output of failed %s\n", port, addr,
               beats, text);
        return 1;
      }
      continue;
    }
    if (inside) {
      uint64_t offset = (addr - job.out_addr) & AddrMask;
      if (offset < job.write_cursor) {
        printf("ERROR port %d: write 0x%010" PRIx64 " x%d below an earlier write of %s\n", port, addr,
               beats, text);
        return 1;
      }
      job.write_cursor = offset + len;
      *job_id = id;
      bool ends_output = job.write_inject_last && offset + len == out_len;
      if (job.write_bursts == job.write_inject_index || ends_output) {
        *resp = job.write_inject_resp;
        job.write_failed = true;
      }
      ++job.write_bursts;
      return 0;
    }
    if (overlaps) {
      printf("ERROR port %d: write 0x%010" PRIx64 " x%d crosses the output edge of %s\n", port, addr, beats,
             text);
      return 1;
    }
    size_t missing = 0;
    for (uint8_t w : job.written) missing += w == 0;
    if (missing > 0) {
      printf("ERROR port %d: write 0x%010" PRIx64 " x%d while %s still misses %zu output bytes\n", port, addr,
             beats, text, missing);
      return 1;
    }
  }
  printf("ERROR port %d: write 0x%010" PRIx64 " x%d outside every queued output\n", port, addr, beats);
  return 1;
}

extern "C" void tb_port_bresp(int port, int id) {
  (void)port;
  Job *job = find_job(id);
  if (job != nullptr) ++job->write_acked;
}

extern "C" int tb_port_wbeat(int port, int id, long long addr_arg, const svBitVecVal *data) {
  uint64_t addr = static_cast<uint64_t>(addr_arg) & AddrMask;
  int errors = 0;
  for (int i = 0; i < 32; ++i) store.write(addr + i, static_cast<uint8_t>(data[i / 4] >> (8 * (i % 4))));
  Job *job = find_job(id);
  if (job == nullptr) return 0;
  for (int i = 0; i < 32; ++i) {
    uint64_t offset = (addr + i - job->out_addr) & AddrMask;
    if (offset >= job->written.size()) {
      if (errors++ == 0)
        printf("ERROR port %d: job %d writes byte 0x%010" PRIx64 " outside its output\n", port, id, addr + i);
      continue;
    }
    if (job->written[offset]++ != 0 && errors++ == 0)
      printf("ERROR port %d: job %d writes output byte %" PRIu64 " twice\n", port, id, offset);
  }
  return errors;
}

// A port reset forgets every job of that copy, with its bursts in flight.
extern "C" void tb_port_reset(int port) {
  for (int id : port_jobs[port]) jobs.erase(id);
  port_jobs[port].clear();
  port_outstanding[port] = 0;
}

// COMPLETION CHECKS

// The model runs on memory as it is at completion, because a merge reads
// records that earlier jobs wrote.
extern "C" int tb_job_evaluate(int id, int *nan) {
  Job *job = find_job(id);
  *nan = 0;
  if (job == nullptr) return -1;
  job->result = rpa::run_job(job->desc, store_reader());
  job->evaluated = true;
  *nan = job->result.nan_seen ? 1 : 0;
  if (!job->desc_ok) return static_cast<int>(rpa::Err::Desc);
  if (job->read_failed) return static_cast<int>(rpa::Err::Read);
  if (job->write_failed) return static_cast<int>(rpa::Err::Write);
  return static_cast<int>(job->result.err);
}

// output against the model, in BF16 or FP32 words
extern "C" int tb_job_check_output(int id) {
  Job *job = find_job(id);
  if (job == nullptr || !job->evaluated) {
    printf("ERROR check of job %d without its model result\n", id);
    return 1;
  }
  const rpa::JobResult &r = job->result;
  char text[160];
  describe(*job, text, sizeof text);
  if ((r.out_addr & AddrMask) != job->out_addr || r.out_bytes.size() != job->written.size()) {
    printf("ERROR %s: model output range changed between doorbell and completion\n", text);
    return 1;
  }
  bool partial = job->desc.op() == rpa::Op::AttnPartial;
  size_t word = partial ? 4 : 2;
  uint32_t d = job->desc.head_dim();
  int errors = 0;
  for (size_t offset = 0; offset < r.out_bytes.size(); offset += word) {
    uint32_t expected = 0;
    uint32_t seen = 0;
    bool unwritten = false;
    for (size_t b = 0; b < word; ++b) {
      expected |= uint32_t{r.out_bytes[offset + b]} << (8 * b);
      seen |= uint32_t{store.read(job->out_addr + offset + b)} << (8 * b);
      unwritten |= job->written[offset + b] == 0;
    }
    if (expected == seen && !unwritten) continue;
    if (errors++ >= MaxReports) continue;
    if (errors == 1) printf("ERROR %s: output mismatch\n", text);
    char where[64];
    if (partial && offset < 256)
      snprintf(where, sizeof where, "header %s[%zu]", offset < 32 ? "m" : offset < 64 ? "l" : "pad",
               (offset % 32) / 4);
    else {
      size_t element = (partial ? offset - 256 : offset) / word;
      snprintf(where, sizeof where, "head %zu element %zu", element / d, element % d);
    }
    printf("  byte %zu (%s): expected 0x%0*x seen 0x%0*x%s\n", offset, where, static_cast<int>(2 * word),
           expected, static_cast<int>(2 * word), seen, unwritten ? " (not written)" : "");
  }
  if (errors > MaxReports) printf("  ... %d words differ\n", errors);
  return errors;
}

extern "C" int tb_job_written_bytes(int id) {
  Job *job = find_job(id);
  if (job == nullptr) return -1;
  int count = 0;
  for (uint8_t w : job->written) count += w != 0;
  return count;
}

// Every expected burst must have been read exactly once and every burst must
// have returned its last beat. A job whose read failed may skip the bursts
// after the failure.
extern "C" int tb_job_check_reads(int id) {
  Job *job = find_job(id);
  if (job == nullptr) return 1;
  char text[160];
  describe(*job, text, sizeof text);
  int errors = 0;
  if (job->outstanding != 0) {
    printf("ERROR %s: completed with %d read bursts still outstanding\n", text, job->outstanding);
    ++errors;
  }
  if (job->write_acked != job->write_bursts) {
    printf("ERROR %s: completed with %d of %d write bursts answered\n", text, job->write_acked,
           job->write_bursts);
    ++errors;
  }
  if (!job->read_failed && job->desc_ok) {
    for (int c = 0; c < NumCategories; ++c) {
      size_t missing = job->by_category[c].size() - job->next[c];
      if (missing == 0) continue;
      const ExpectedBurst &e = job->bursts[job->by_category[c][job->next[c]]];
      printf("ERROR %s: completed with %zu %s bursts never read, first 0x%010" PRIx64 " x%u\n", text, missing,
             CategoryNames[c], e.addr, e.beats);
      ++errors;
    }
  }
  return errors;
}

// Every output byte written once and every write burst answered
extern "C" int tb_job_writes_done(int id) {
  Job *job = find_job(id);
  if (job == nullptr || job->written.empty()) return 0;
  for (uint8_t w : job->written)
    if (w == 0) return 0;
  return job->write_acked == job->write_bursts ? 1 : 0;
}

extern "C" void tb_job_retire(int id) { tb_job_forget(id); }

// FLOAT64 CHECK DUMP

// Appends one JSON line for an attention descriptor, with the output read
// from out_addr. A merge of a split sequence is dumped with the descriptor
// of the unsplit job.
extern "C" void tb_json_dump(const char *path, const char *name, const svBitVecVal *regs, long long out_addr) {
  rpa::Descriptor d = unpack_regs(regs);
  uint32_t e = d.fmt_field() == 1 ? 2 : 1;
  uint32_t dim = d.head_dim();
  uint32_t heads = d.heads();
  auto hex = [](std::string &s, uint64_t addr, size_t len) {
    static const char digits[] = "0123456789abcdef";
    for (size_t i = 0; i < len; ++i) {
      uint8_t b = store.read(addr + i);
      s.push_back(digits[b >> 4]);
      s.push_back(digits[b & 15]);
    }
  };
  std::string query, keys, values, out;
  hex(query, d.q_addr, 2ull * heads * dim);
  uint32_t first = d.tok_begin > d.win_begin ? d.tok_begin : d.win_begin;
  for (uint32_t t = first; t < d.tok_end; ++t) {
    uint64_t entry = (d.bt_addr + 4ull * (t / 16)) & AddrMask;
    uint64_t page = 0;
    for (int b = 0; b < 4; ++b) page |= uint64_t{store.read(entry + b)} << (8 * b);
    uint64_t row = page * d.page_stride + uint64_t{t % 16} * dim * e;
    hex(keys, d.k_base + row, dim * e);
    hex(values, d.v_base + row, dim * e);
  }
  hex(out, static_cast<uint64_t>(out_addr), 2ull * heads * dim);
  FILE *file = fopen(path, "a");
  if (file == nullptr) {
    printf("ERROR cannot append to %s\n", path);
    return;
  }
  fprintf(file,
          "{\"name\": \"%s\", \"fmt\": \"%s\", \"d\": %u, \"g\": %u, \"k_scale\": \"0x%08x\", "
          "\"v_scale\": \"0x%08x\", \"query\": \"%s\", \"keys\": \"%s\", \"values\": \"%s\", \"out\": \"%s\"}\n",
          name, e == 2 ? "bf16" : "fp8", dim, heads, d.k_scale, d.v_scale, query.c_str(), keys.c_str(),
          values.c_str(), out.c_str());
  fclose(file);
}
