#include "rmr_options.h"

#include <algorithm>
#include <cstdlib>
#include <sstream>

#include "rmr_corners.h"
#include <functional>
#include <map>

namespace rmr {

namespace {

// Sizes of the builds in the package.
bool build_config(const std::string& name, Config* config, unsigned* payload_bits, unsigned* share_entries,
                  unsigned* addr_bits, unsigned* hist_bits) {
  Config c;
  *payload_bits = 16;
  *share_entries = 32;
  *addr_bits = 16;
  *hist_bits = 16;
  if (name == "default") {
    c.movelim = true;
    c.membyp = true;
  } else if (name == "plain") {
  } else if (name == "movelim") {
    c.movelim = true;
  } else if (name == "membyp") {
    c.membyp = true;
  } else if (name == "formal") {
    c.width = 2;
    c.int_arch = 4;
    c.fp_arch = 4;
    c.int_phys = 12;
    c.fp_phys = 12;
    c.rob_rows = 4;
    c.snapshots = 2;
    c.share_entries = 4;
    c.share_ports = 1;
    c.movelim = true;
    c.membyp = true;
    *payload_bits = 2;
    *share_entries = 4;
    *addr_bits = 4;
    *hist_bits = 4;
  } else {
    return false;
  }
  *config = c;
  return true;
}

bool parse_number(const std::string& text, double* value) {
  char* end = nullptr;
  *value = std::strtod(text.c_str(), &end);
  return !text.empty() && end && *end == '\0';
}

}  // namespace

bool Options::parse(int argc, char** argv, std::string* error) {
  auto unsigned_field = [](uint64_t* field) {
    return [field](const std::string& text) {
      double value;
      if (!parse_number(text, &value) || value < 0) return false;
      *field = static_cast<uint64_t>(value);
      return true;
    };
  };
  auto small_field = [](unsigned* field) {
    return [field](const std::string& text) {
      double value;
      if (!parse_number(text, &value) || value < 0 || value > 1e9) return false;
      *field = static_cast<unsigned>(value);
      return true;
    };
  };
  auto rate_field = [](double* field) {
    return [field](const std::string& text) {
      double value;
      if (!parse_number(text, &value) || value < 0 || value > 1) return false;
      *field = value;
      return true;
    };
  };

  std::map<std::string, std::function<bool(const std::string&)>> handlers = {
      {"--elf", [this](const std::string& text) { elf = text; return true; }},
      {"--log", [this](const std::string& text) { log = text; return true; }},
      {"--build", [this](const std::string& text) { build = text; return true; }},
      {"--mode",
       [this](const std::string& text) {
         if (text == "replay") {
           mode = Mode::Replay;
         } else if (text == "throughput") {
           mode = Mode::Throughput;
         } else if (text == "random") {
           mode = Mode::Random;
         } else {
           return false;
         }
         return true;
       }},
      {"--seed", unsigned_field(&seed)},
      {"--max-cycles", unsigned_field(&max_cycles)},
      {"--watchdog", unsigned_field(&watchdog)},
      {"--random-length", small_field(&random_length)},
      {"--random-fp", rate_field(&random_fp)},
      {"--random-fsw", rate_field(&random_fsw)},
      {"--cover",
       [this](const std::string& text) {
         std::istringstream names(text);
         std::string name;
         while (std::getline(names, name, ',')) {
           const auto& known = Corners::names();
           if (std::find(known.begin(), known.end(), name) == known.end()) return false;
           covers.push_back(name);
         }
         return !covers.empty();
       }},
      {"--mispredict", rate_field(&mispredict)},
      {"--wrong-mispredict", rate_field(&wrong_mispredict)},
      {"--low-conf", rate_field(&low_conf)},
      {"--low-conf-mispredict", rate_field(&low_conf_mispredict)},
      {"--low-conf-other", rate_field(&low_conf_other)},
      {"--group-end", rate_field(&group_end)},
      {"--decode-gap", rate_field(&decode_gap)},
      {"--exception", rate_field(&exception)},
      {"--mismatch", rate_field(&mismatch)},
      {"--mismatch-send", rate_field(&mismatch_send)},
      {"--dispatch-stall", rate_field(&dispatch_stall)},
      {"--commit-rate", rate_field(&commit_rate)},
      {"--issue-rate", rate_field(&issue_rate)},
      {"--latency", small_field(&latency)},
      {"--resolve-delay", small_field(&resolve_delay)},
      {"--noise", rate_field(&noise)},
      {"--resets", small_field(&resets)},
      {"--reset-gap-min", unsigned_field(&reset_gap_min)},
      {"--reset-gap-max", unsigned_field(&reset_gap_max)},
      {"--target-upc",
       [this](const std::string& text) { return parse_number(text, &target_upc) && target_upc >= 0; }},
      {"--target-recovery",
       [this](const std::string& text) {
         double value;
         if (!parse_number(text, &value) || value < 0) return false;
         target_recovery = static_cast<int>(value);
         return true;
       }},
      {"--target-moves-eliminated", unsigned_field(&target_moves_eliminated)},
      {"--target-bypasses", unsigned_field(&target_bypasses)},
      {"--target-mismatches", unsigned_field(&target_mismatches)},
      {"--target-move-elim",
       [this](const std::string& text) {
         return parse_number(text, &target_move_elim) && target_move_elim >= 0 && target_move_elim <= 100;
       }},
  };

  for (int i = 1; i < argc; ++i) {
    const std::string name = argv[i];
    if (!name.empty() && name[0] == '+') continue;
    if (name == "--trace") {
      trace = true;
      continue;
    }
    const auto handler = handlers.find(name);
    if (handler == handlers.end()) {
      *error = "unknown option " + name;
      return false;
    }
    if (i + 1 >= argc) {
      *error = "option " + name + " needs a value";
      return false;
    }
    if (!handler->second(argv[++i])) {
      *error = "bad value for " + name + ": " + argv[i];
      return false;
    }
  }

  if (!build_config(build, &config, &payload_bits, &share_entries, &addr_bits, &hist_bits)) {
    *error = "unknown build " + build;
    return false;
  }
  if ((target_move_elim >= 0 || target_moves_eliminated > 0) && !config.movelim) {
    *error = "move targets need a build with move elimination";
    return false;
  }
  if (mode != Mode::Random && (elf.empty() || log.empty())) {
    *error = "replay and throughput modes need --elf and --log";
    return false;
  }
  if (mode != Mode::Random && (config.int_arch != 32 || config.fp_arch != 32)) {
    *error = "programs need 32 architectural registers per class; use --mode random on build " + build;
    return false;
  }
  if (latency == 0) latency = 1;
  if (mode == Mode::Throughput) {
    issue_rate = 1.0;
    latency = 1;
  }
  if (reset_gap_max < reset_gap_min) reset_gap_max = reset_gap_min;
  return true;
}

}  // namespace rmr
