#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "harness.h"
#include "verilated.h"

namespace {

void usage() {
  std::printf(
      "usage: kok_sim --elf F --commits F [--l2-latency N] [--backpressure P] [--seed S]\n"
      "               [--mode step|stream] [--ref both|model] [--mem BASE:SIZE]\n               [--max-cycles N] [--rerr-rate P] [--werr-rate P]\n"
      "               [--flush-rate P] [--reset-at CYCLE] [--reset-cycles N] [--reset-on-mmu-hold]\n"
      "               [--mmu-stall P:N] [--no-wrong-path] [--keep-going]\n               [--full-isa] [--mark-max-cycles N:C] [--mark-max-exec N:C] [--mark-max-of N:M]\n               [--mark-max-exec-of N:M]\n"
      "               [--mark-min-read N:F] [--mark-gather N:L[:S]] [--mark-hit-rate N:F] [--mark-no-memory N]\n               [--mark-memory N]"
      " [--resp-stall P:N] [--scalar-wait]\n"
      "               [--vcd F] [--stats] [+verilator+...]\n");
}

bool probability(const char* text, double& value) {
  char* end;
  value = std::strtod(text, &end);
  return *end == 0 && value >= 0 && value <= 1;
}

bool number(const char* text, uint64_t& value) {
  char* end;
  value = std::strtoull(text, &end, 0);
  return *end == 0 && *text != 0;
}

// Region number and limit, as N:LIMIT
bool region_limit(const char* text, unsigned& region, std::string& limit) {
  const char* colon = std::strchr(text, ':');
  uint64_t n = 0;
  if (colon == nullptr || !number(std::string(text, colon).c_str(), n) || n == 0 || n > 2047) return false;
  region = unsigned(n);
  limit = colon + 1;
  return !limit.empty();
}

}  // namespace

int main(int argc, char** argv) {
  kok::Options options;
  options.argc = argc;
  options.argv = argv;
  for (int i = 1; i < argc; i++) {
    std::string name = argv[i];
    if (name.rfind("+verilator+", 0) == 0) continue;  // taken by the Verilator context
    if (name == "--stats") {
      options.stats = true;
      continue;
    }
    if (name == "--no-wrong-path") {
      options.wrong_path = false;
      continue;
    }
    if (name == "--keep-going") {
      options.keep_going = true;
      continue;
    }
    if (name == "--scalar-wait") {
      options.scalar_wait = true;
      continue;
    }
    if (name == "--reset-on-mmu-hold") {
      options.reset_on_mmu_hold = true;
      continue;
    }
    if (name == "--full-isa") {
      options.full_isa = true;
      continue;
    }
    if (name == "-h" || name == "--help") {
      usage();
      return 0;
    }
    if (i + 1 >= argc) {
      std::printf("kok_sim: FAIL option %s needs a value\n", name.c_str());
      return 2;
    }
    const char* value = argv[++i];
    uint64_t n = 0;
    bool ok = true;
    if (name == "--elf") {
      options.elf = value;
    } else if (name == "--commits") {
      options.commits = value;
    } else if (name == "--vcd") {
      options.vcd = value;
    } else if (name == "--l2-latency") {
      ok = number(value, n) && n >= 1 && n <= 100000;
      options.latency = unsigned(n);
    } else if (name == "--backpressure") {
      ok = probability(value, options.backpressure) && options.backpressure < 1;
    } else if (name == "--resp-stall") {
      // P:N, the share of responses held and the cycles each is held
      const char* colon = std::strchr(value, ':');
      ok = colon != nullptr && probability(std::string(value, colon).c_str(), options.resp_stall_rate) &&
           number(colon + 1, n) && n >= 1 && n <= 100000;
      options.resp_stall_cycles = unsigned(n);
    } else if (name == "--mmu-stall") {
      // P:N, the share of MMU requests held and the cycles each is held
      const char* colon = std::strchr(value, ':');
      ok = colon != nullptr && probability(std::string(value, colon).c_str(), options.mmu_stall_rate) &&
           number(colon + 1, n) && n >= 1 && n <= 100000;
      options.mmu_stall_cycles = unsigned(n);
    } else if (name == "--seed") {
      ok = number(value, options.seed);
    } else if (name == "--mode") {
      ok = std::strcmp(value, "step") == 0 || std::strcmp(value, "stream") == 0;
      options.step = std::strcmp(value, "step") == 0;
    } else if (name == "--max-cycles") {
      ok = number(value, options.max_cycles) && options.max_cycles > 0;
    } else if (name == "--rerr-rate") {
      ok = probability(value, options.read_error_rate);
    } else if (name == "--werr-rate") {
      ok = probability(value, options.write_error_rate);
    } else if (name == "--flush-rate") {
      ok = probability(value, options.flush_rate);
    } else if (name == "--ref") {
      ok = std::strcmp(value, "model") == 0 || std::strcmp(value, "both") == 0;
      options.model_only = std::strcmp(value, "model") == 0;
    } else if (name == "--mem") {
      char* end;
      options.mem_base = std::strtoull(value, &end, 0);
      ok = *end == ':';
      if (ok) {
        options.mem_size = std::strtoull(end + 1, &end, 0);
        ok = *end == 0 && options.mem_size > 0;
      }
    } else if (name == "--mark-max-cycles" || name == "--mark-max-exec" || name == "--mark-max-of" ||
               name == "--mark-max-exec-of" || name == "--mark-min-read") {
      unsigned region = 0;
      std::string limit;
      ok = region_limit(value, region, limit);
      if (ok && name == "--mark-max-cycles") {
        ok = number(limit.c_str(), n);
        options.mark_max_cycles[region] = n;
      } else if (ok && name == "--mark-max-exec") {
        ok = number(limit.c_str(), n);
        options.mark_max_exec[region] = n;
      } else if (ok && name == "--mark-max-of") {
        ok = number(limit.c_str(), n) && n > 0;
        options.mark_max_of[region] = unsigned(n);
      } else if (ok && name == "--mark-max-exec-of") {
        ok = number(limit.c_str(), n) && n > 0 && n < 2048;
        options.mark_max_exec_of[region] = unsigned(n);
      } else if (ok) {
        double share = 0;
        ok = probability(limit.c_str(), share);
        options.mark_min_read[region] = share;
      }
    } else if (name == "--mark-gather") {
      // N:LARGE or N:LARGE:SMALL, elements per cycle on each build
      unsigned region = 0;
      std::string limit;
      char* end = nullptr;
      ok = region_limit(value, region, limit);
      double large = ok ? std::strtod(limit.c_str(), &end) : 0;
      double small = large;
      ok = ok && end != limit.c_str() && large >= 0 && (*end == 0 || *end == ':');
      if (ok && *end == ':') {
        const char* start = end + 1;
        small = std::strtod(start, &end);
        ok = end != start && *end == 0 && small >= 0;
      }
      options.mark_gather[region] = {large, small};
    } else if (name == "--mark-hit-rate") {
      unsigned region = 0;
      std::string limit;
      double share = 0;
      ok = region_limit(value, region, limit) && probability(limit.c_str(), share);
      options.mark_hit_rate[region] = share;
    } else if (name == "--mark-no-memory") {
      ok = number(value, n) && n > 0 && n < 2048;
      options.mark_no_memory.insert(unsigned(n));
    } else if (name == "--mark-memory") {
      ok = number(value, n) && n > 0 && n < 2048;
      options.mark_memory.insert(unsigned(n));
    } else if (name == "--reset-at") {
      ok = number(value, n);
      options.reset_at = int64_t(n);
    } else if (name == "--reset-cycles") {
      ok = number(value, n) && n >= 1 && n <= 1000;
      options.reset_cycles = unsigned(n);
    } else {
      std::printf("kok_sim: FAIL unknown option %s\n", name.c_str());
      usage();
      return 2;
    }
    if (!ok) {
      std::printf("kok_sim: FAIL bad value %s for %s\n", value, name.c_str());
      return 2;
    }
  }
  if (options.elf.empty() || options.commits.empty()) {
    std::printf("kok_sim: FAIL --elf and --commits are required\n");
    usage();
    return 2;
  }

  if ((options.reset_cycles > 0 || options.reset_on_mmu_hold) && options.reset_at < 0) {
    std::printf("kok_sim: FAIL --reset-cycles and --reset-on-mmu-hold need --reset-at\n");
    return 2;
  }

#if !VM_TRACE
  if (!options.vcd.empty()) {
    std::printf("kok_sim: FAIL --vcd needs a build with tracing\n");
    return 2;
  }
#endif

  kok::Harness harness(options);
  return harness.run();
}
