// Coverage builds: one coverage file per simulation process
#include "verilated.h"

#include <cstdio>
#include <cstdlib>
#include <string>
#include <unistd.h>

// Every simulation of a test target writes into the same working folder, and
// several run at once, so the default coverage.dat would be overwritten. When
// VRX_COVERAGE_DIR is set, each process leaves <pid>.run at start and writes
// <pid>.dat at $finish, so a run that never finishes is seen as a .run alone.
namespace {

std::string coverage_path(const char* suffix) {
    const char* folder = std::getenv("VRX_COVERAGE_DIR");
    if (!folder || !*folder) return "";
    return std::string(folder) + "/" + std::to_string(getpid()) + suffix;
}

struct RunMarker {
    RunMarker() {
        const std::string path = coverage_path(".run");
        if (path.empty()) return;
        FILE* marker = std::fopen(path.c_str(), "w");
        FILE* command = std::fopen("/proc/self/cmdline", "r");
        if (marker && command) {
            for (int ch = std::fgetc(command); ch != EOF; ch = std::fgetc(command))
                std::fputc(ch ? ch : ' ', marker);
            std::fputc('\n', marker);
        }
        if (command) std::fclose(command);
        if (marker) std::fclose(marker);
    }
} run_marker;

}  // namespace

// Replaces Verilator's own vl_finish (built with -DVL_USER_FINISH)
void vl_finish(const char* filename, int linenum, const char* hier) VL_MT_UNSAFE {
    (void)hier;
    VL_PRINTF("- %s:%d: Verilog $finish\n", filename, linenum);
    const std::string path = coverage_path(".dat");
    if (!path.empty()) Verilated::threadContextp()->coverageFilename(path);
    Verilated::threadContextp()->gotFinish(true);
}
