#include "cover_points.h"

#include <cstdio>
#include <map>

namespace cover {

namespace {

std::map<std::string, uint64_t>& bins() {
  static std::map<std::string, uint64_t> table;
  return table;
}

}  // namespace

void hit(const std::string& bin, uint64_t times) { bins()[bin] += times; }

uint64_t count(const std::string& bin) {
  const auto found = bins().find(bin);
  return found == bins().end() ? 0 : found->second;
}

std::string record_path(const std::vector<std::string>& args) {
  const std::string prefix = "+verilator+coverage+file+";
  for (const std::string& arg : args) {
    if (arg.rfind(prefix, 0) != 0) continue;
    std::string path = arg.substr(prefix.size());
    const size_t dot = path.rfind('.');
    const size_t slash = path.rfind('/');
    if (dot != std::string::npos && (slash == std::string::npos || dot > slash)) path.resize(dot);
    return path + ".bins";
  }
  return "";
}

bool write_record(const std::string& path, const std::string& test) {
  FILE* file = std::fopen(path.c_str(), "w");
  if (!file) return false;
  std::fprintf(file, "# cover points of %s\n", test.c_str());
  for (const auto& entry : bins())
    std::fprintf(file, "%s %llu\n", entry.first.c_str(), static_cast<unsigned long long>(entry.second));
  return std::fclose(file) == 0;
}

}  // namespace cover
