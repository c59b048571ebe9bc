#include "cover.h"

#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>

namespace tb {

namespace {

class CoverCounts {
 public:
  ~CoverCounts() { write(); }

  void hit(const char* name) { ++counts_[name]; }

  void write() const {
    const char* path = std::getenv("ILM_COVER_FILE");
    if (!path || !*path) return;
    std::FILE* file = std::fopen(path, "w");
    if (!file) {
      std::fprintf(stderr, "cannot write cover counts to %s\n", path);
      return;
    }
    for (const auto& [name, count] : counts_) std::fprintf(file, "%s %llu\n", name.c_str(), count);
    std::fclose(file);
  }

 private:
  std::map<std::string, unsigned long long> counts_;
};

CoverCounts& counts() {
  static CoverCounts instance;
  return instance;
}

// constructed before main, so a run with no hit still writes an empty file
[[maybe_unused]] const CoverCounts& early_counts = counts();

}  // namespace

void cover_hit(const char* name) { counts().hit(name); }

}  // namespace tb
