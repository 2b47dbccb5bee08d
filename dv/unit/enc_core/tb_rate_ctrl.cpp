// Unit test of the rate model with the irregular decide and report timing of a decoder front.
#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vtb_rate_ctrl.h"
#include "tb_config.h"
#include "verilated.h"

namespace {

struct Expect {
    int qp_plain;  // QP(n) with the flatness flag clear
    int qp_flat;   // QP(n) with the flag set
    int coarse;
    int flat;
    int con;
    int stuff;
};

// MODEL OF ONE SLICE LINE
// Contents are drawn as the groups are decided, as a coder would produce them.
std::vector<Expect> model_line(const Config& cfg, int l, int& fraction, std::mt19937& rng) {
    const int G = cfg.groups;
    const long wb = long(cfg.width) * cfg.bpp_x16;
    const int budget = int(((l + 1) * wb) / 16 - (l * wb) / 16);
    std::uniform_int_distribution<int> pct(0, 99);
    std::uniform_int_distribution<int> cheap(5, 40);
    std::uniform_int_distribution<int> any(5, cfg.worst);
    int mix = pct(rng);  // share of expensive groups on this line

    std::vector<Expect> out(G);
    std::vector<int> full(G), drain(G);
    auto full_at = [&](int n) { return n < 0 ? cfg.init_offset : full[n]; };
    auto con_at = [&](int n) { return n < 0 ? 0 : out[n].con; };
    auto drain_at = [&](int n) { return n < 0 ? 0 : drain[n]; };
    int drain_sum = 0;
    for (int n = 0; n < G; n++) {
        int pixels = (n == G - 1) ? cfg.last_pixels : 3;
        int t = pixels * cfg.bpp_x16 + fraction;
        drain[n] = t >> 4;
        fraction = t & 15;
        drain_sum += drain[n];

        Expect& e = out[n];
        int frc = full_at(n - 2) + cfg.ramp_step * std::max(0, n - G + 33);
        int region = 0;
        for (int k = 0; k < 15; k++) region += frc >= cfg.rc_th[k];
        int act = con_at(n - 2) >= cfg.act_th ? cfg.act_delta : 0;
        int base = cfg.qp_base + cfg.rc_ofs[region] + act;
        e.qp_plain = std::clamp(base, 0, cfg.qp_max);
        e.qp_flat = std::clamp(base - cfg.flat_delta, 0, cfg.qp_max);

        int xp = n == 0 ? 0 : out[n - 1].coarse ? 18 : cfg.worst;
        int a = std::max(0, full_at(n - 2) + xp - drain_at(n - 1));
        int est = a + cfg.worst - drain[n];
        e.coarse = !(est <= cfg.model_size &&
                     est + 18 * (G - 1 - n) - (budget - drain_sum) <= cfg.init_offset - cfg.flush);
        e.flat = (n > 0 && !out[n - 1].coarse) ? (pct(rng) < 30) : 0;
        e.con = e.coarse ? 18 : (pct(rng) < mix ? any(rng) : cheap(rng));
        int pre = full_at(n - 1) + e.con - drain[n];
        e.stuff = std::max(0, -pre);
        full[n] = pre + e.stuff;
    }
    return out;
}

}  // namespace

int main(int argc, char** argv) {
    VerilatedContext ctx;
    ctx.commandArgs(argc, argv);
    unsigned seed = 1;
    for (int i = 1; i < argc; i++) {
        if (std::string(argv[i]).rfind("+seed=", 0) == 0) seed = unsigned(std::stoul(argv[i] + 6));
    }
    std::mt19937 rng(seed);
    std::uniform_int_distribution<int> pct(0, 99);
    Vtb_rate_ctrl top(&ctx);
    uint64_t cycle = 0;
    auto tick = [&]() {
        top.clk = 0;
        top.eval();
        ctx.timeInc(1);
        top.clk = 1;
        top.eval();
        ctx.timeInc(1);
        cycle++;
    };

    top.rst_n = 0;
    top.clk = 0;
    tick();
    tick();
    top.rst_n = 1;

    // Bank 0 at 8 bpp near the minimum width, bank 1 with a small model that stuffs.
    Config banks[2] = {make_config(8, 0, 288, 128, 0), make_config(12, 1, 296, 288, 0)};
    banks[1].init_offset = banks[1].flush + 18 + 30;
    banks[1].model_size = banks[1].init_offset + banks[1].worst + 500;
    for (int k = 0; k < 15; k++) banks[1].rc_th[k] = 35 * (k + 1);
    banks[1].act_th = 0;
    banks[1].slice_height = 3;
    for (int b = 0; b < 2; b++) {
        load_config(banks[b], [&](int addr, int data) {
            top.cfg_we = 1;
            top.cfg_bank_sel = b;
            top.cfg_addr = addr;
            top.cfg_data = uint32_t(data);
            tick();
        });
    }
    top.cfg_we = 0;

    struct Report {
        int con, stuff;
        uint64_t due;
        int line, group;
    };
    std::deque<Report> reports;
    int groups = 0, coarse = 0, stuffed = 0, lines = 0;
    int fraction = 0;
    int last_qp = 0;
    int abandoned = 0;
    const int total_lines = 48;
    for (int line = 0; line < total_lines; line++) {
        int bank = (line / 6) & 1;
        const Config& cfg = banks[bank];
        int l = line % 6 % cfg.slice_height;
        if (l == 0) fraction = 0;
        std::vector<Expect> expect = model_line(cfg, l, fraction, rng);

        // The next line may start in the cycle after the last decision, with reports pending.
        int gap = pct(rng) < 50 ? 0 : pct(rng) % 5;
        uint64_t line_cycle = 0;
        std::vector<uint64_t> report_cycle(expect.size(), 0);  // 0 until reported
        uint64_t last_decide_cycle = 0;
        int n = 0, wait = gap;
        bool started = false;
        int slow = pct(rng) < 50 ? 0 : 40;  // chance of holding a ready decision
        // A decoder gives up a line on a slice error and resumes at the next slice row.
        int last = int(expect.size());
        if (l == cfg.slice_height - 1 && pct(rng) < 30) {
            last = 1 + pct(rng) * (last - 2) / 99;
            abandoned++;
        }
        while (n < last || (!reports.empty() && line == total_lines - 1)) {
            top.line_start = 0;
            top.row_start = 0;
            top.decide_en = 0;
            top.decide_flat = 0;
            top.report_en = 0;
            top.cfg_sel = bank;
            if (!started) {
                if (wait-- <= 0) {
                    top.line_start = 1;
                    top.row_start = (l == 0);
                    started = true;
                    line_cycle = cycle;
                }
            }
            bool do_decide = false;
            if (started && !top.line_start && n < last) {
                top.eval();
                // Ready for group n by two cycles after the report of n - 2 and the decision
                // of n - 1, and by two cycles after the line start for group 0.
                uint64_t bound = n == 0   ? line_cycle + 2
                                 : n == 1 ? std::max(last_decide_cycle + 2, line_cycle + 4)
                                          : std::max(report_cycle[n - 2], last_decide_cycle) + 2;
                bool known = n < 2 || report_cycle[n - 2] != 0;
                if (!top.decide_ready && known && cycle > bound) {
                    std::printf("FAIL seed %u line %d group %d: not ready %llu cycles after its inputs\n",
                                seed, line, n, (unsigned long long)(cycle - bound + 2));
                    return 1;
                }
                do_decide = top.decide_ready && pct(rng) >= slow;
            }
            if (do_decide) {
                const Expect& e = expect[n];
                top.decide_en = 1;
                top.decide_flat = e.flat;
                top.eval();
                int want_qp = e.flat ? e.qp_flat : e.qp_plain;
                int want_prev = n == 0 ? e.qp_plain : last_qp;
                if (top.decide_qp != want_qp || top.decide_coarse != e.coarse ||
                    top.prev_qp != want_prev) {
                    std::printf("FAIL seed %u line %d group %d: qp %d coarse %d prev %d, expected %d %d %d\n",
                                seed, line, n, top.decide_qp, top.decide_coarse, top.prev_qp, want_qp,
                                e.coarse, want_prev);
                    return 1;
                }
                last_qp = want_qp;
                uint64_t due = cycle + 1 + pct(rng) % 4;
                if (!reports.empty()) due = std::max(due, reports.back().due + 1);
                reports.push_back({e.con, e.stuff, due, line, n});
                coarse += e.coarse;
                last_decide_cycle = cycle;
                n++;
                groups++;
            }
            if (!reports.empty() && reports.front().due <= cycle) {
                top.report_en = 1;
                top.report_con = reports.front().con;
                top.eval();
                if (top.report_stuff != reports.front().stuff) {
                    std::printf("FAIL seed %u line %d: stuffing %d, expected %d\n", seed, line,
                                top.report_stuff, reports.front().stuff);
                    return 1;
                }
                stuffed += reports.front().stuff > 0;
                if (reports.front().line == line) report_cycle[reports.front().group] = cycle;
                reports.pop_front();
            }
            tick();
            if (cycle > 2000000) {
                std::printf("FAIL seed %u: time-out\n", seed);
                return 1;
            }
        }
        lines++;
    }
    if (coarse == 0 || stuffed == 0 || abandoned == 0) {
        std::printf("FAIL seed %u: coverage coarse %d stuffed %d abandoned %d\n", seed, coarse, stuffed,
                    abandoned);
        return 1;
    }
    top.final();
    std::printf("PASS seed %u: %d lines (%d given up), %d groups, %d coarse, %d stuffed\n", seed, lines,
                abandoned, groups, coarse, stuffed);
    return 0;
}
