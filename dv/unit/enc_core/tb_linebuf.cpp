// Unit test of the line buffer with random read and write cadences, as the encoder and decoder use it.
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "Vtb_linebuf.h"
#include "verilated.h"

int main(int argc, char** argv) {
    VerilatedContext ctx;
    ctx.commandArgs(argc, argv);
    unsigned seed = 1;
    int max_width = 0;
    for (int i = 1; i < argc; i++) {
        std::string arg(argv[i]);
        if (arg.rfind("+seed=", 0) == 0) seed = unsigned(std::stoul(arg.substr(6)));
        if (arg.rfind("+max_width=", 0) == 0) max_width = std::stoi(arg.substr(11));
    }
    if (max_width == 0) {
        std::printf("FAIL: +max_width= must give the MAX_SLICE_WIDTH of the build\n");
        return 1;
    }
    std::mt19937_64 rng(seed);
    std::uniform_int_distribution<int> pct(0, 99);
    Vtb_linebuf top(&ctx);
    auto tick = [&]() {
        top.clk = 0;
        top.eval();
        ctx.timeInc(1);
        top.clk = 1;
        top.eval();
        ctx.timeInc(1);
    };
    top.rst_n = 0;
    top.line_start = 0;
    top.rd_next = 0;
    top.wr_en = 0;
    tick();
    tick();
    top.rst_n = 1;

    const uint64_t mask = (uint64_t(1) << 38) - 1;
    auto pick_width = [&](int line) {
        return (line % 5 == 0) ? max_width : 2 * (4 + pct(rng) * (max_width / 2 - 4) / 99);
    };
    // Lines overlap as in a loop with a pipeline: the reads of line L + 1 may start in the cycle
    // of the last write of line L, and writes trail the reads by a few pixels.
    const int lines = 40;
    std::vector<std::vector<uint64_t>> written(lines);
    std::vector<int> width(lines);
    for (int line = 0; line < lines; line++) width[line] = pick_width(line);
    int read_line = -1, reads = 0;
    int write_line = 0, writes = 0;
    int checked = 0, overlaps = 0;
    int lag = 1, read_pct = 100, write_pct = 100, gap = 0;
    uint64_t cycles = 0;
    while (write_line < lines) {
        top.line_start = 0;
        top.rd_next = 0;
        top.wr_en = 0;

        // write stream: rec(x) only after prev(x) was read
        bool write = false;
        if (write_line <= read_line && writes < width[write_line]) {
            int behind = reads - writes;
            if (write_line < read_line) behind = width[write_line] - writes + reads;
            write = behind > lag || (behind > 0 && pct(rng) < write_pct);
        }
        bool line_written = write_line > read_line ||
                            (write_line == read_line && writes + (write ? 1 : 0) == width[write_line]);

        // read stream: a new line once the old one is read and written, this cycle included
        bool start = false;
        if (read_line + 1 < lines && (read_line < 0 || (reads == width[read_line] && line_written))) {
            start = gap-- <= 0;
        }
        if (start) {
            top.line_start = 1;
            if (write && writes + 1 == width[write_line]) overlaps++;
            read_line++;
            reads = 0;
            lag = 1 + pct(rng) % 4;
            read_pct = pct(rng) < 50 ? 100 : 70;
            write_pct = pct(rng) < 50 ? 100 : 70;
            gap = pct(rng) < 50 ? 0 : pct(rng) % 6;
        }
        if (read_line >= 0 && reads < width[read_line] && pct(rng) < read_pct) top.rd_next = 1;
        top.wr_en = write;
        top.eval();

        if (top.rd_next) {
            if (!top.rd_valid) {
                std::printf("FAIL seed %u line %d: read %d without rd_valid\n", seed, read_line, reads);
                return 1;
            }
            if (read_line > 0 && reads < width[read_line - 1]) {
                uint64_t got = uint64_t(top.rd_pix) & mask;
                uint64_t want = written[read_line - 1][reads];
                if (got != want) {
                    std::printf("FAIL seed %u line %d x %d: read %llx expected %llx\n", seed, read_line,
                                reads, (unsigned long long)got, (unsigned long long)want);
                    return 1;
                }
                checked++;
            }
            reads++;
        }
        if (write) {
            uint64_t value = rng() & mask;
            top.wr_pix = value;
            top.eval();
            written[write_line].push_back(value);
            if (++writes == width[write_line]) {
                write_line++;
                writes = 0;
            }
        }
        tick();
        if (++cycles > uint64_t(lines) * 20 * max_width) {
            std::printf("FAIL seed %u: time-out, read line %d x %d, write line %d x %d\n", seed, read_line, reads, write_line, writes);
            return 1;
        }
    }
    if (overlaps == 0) {
        std::printf("FAIL seed %u: no line start shared a cycle with the last write\n", seed);
        return 1;
    }
    top.final();
    std::printf("PASS seed %u: %d pixels read back, %d overlapped line starts\n", seed, checked, overlaps);
    return 0;
}
