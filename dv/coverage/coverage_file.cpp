#include <cstdlib>
#include <string>
#include <unistd.h>
#include <vector>

// Every run of a coverage build writes its own data file into
// KOK_COVERAGE_DIR, because many runs share one working folder. Verilator's
// generated main takes the file name only from the command line, so the
// process starts itself again once with the plusarg added.
__attribute__((constructor)) static void name_coverage_file(int argc, char** argv, char**) {
  const char* folder = std::getenv("KOK_COVERAGE_DIR");
  if (folder == nullptr || std::getenv("KOK_COVERAGE_NAMED") != nullptr) return;
  setenv("KOK_COVERAGE_NAMED", "1", 1);

  static std::string plusarg =
      std::string("+verilator+coverage+file+") + folder + "/" + std::to_string(getpid()) + ".dat";
  std::vector<char*> args(argv, argv + argc);
  args.push_back(plusarg.data());
  args.push_back(nullptr);
  execv("/proc/self/exe", args.data());
}
