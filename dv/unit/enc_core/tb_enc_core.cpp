// Unit test of the encoder coding core against a small model of the bitstream and rate rules.
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vtb_enc_core.h"
#include "tb_config.h"
#include "verilated.h"
#ifdef TRACE
#include "verilated_vcd_c.h"
#endif

namespace {

struct Record {
    int mode = 0;  // 0 DPCM, 1 BP, 2 ICH, 3 coarse
    int bp_offset = 0;
    int ich_index[3] = {};
    int flat_next = 0;
    int qp = 0;
    int shift[3] = {};
    int size[3] = {};
    int pred_size[3] = {};
    int residual[3][3] = {};
    int stuff[3] = {};
    int elem_len[3] = {};
    int line_first = 0, line_last = 0, row_first = 0, frame_first = 0, parity = 0;
};

using Pixel = std::array<int, 3>;

int floor_half(int v) { return v >= 0 ? v / 2 : -((-v + 1) / 2); }

Pixel color_forward(const Config& cfg, const Pixel& bus) {
    int mask = (1 << cfg.bd) - 1;
    int r = bus[0] & mask, g = bus[1] & mask, b = bus[2] & mask;
    if (cfg.ycbcr) return {r, g, b};
    int co = r - b;
    int t = b + floor_half(co);
    int cg = g - t;
    int y = t + floor_half(cg);
    return {y, co + (1 << cfg.bd), cg + (1 << cfg.bd)};
}

int quantize(int e, int q) {
    if (q == 0) return e;
    int mag = std::abs(e);
    int level = (mag + (1 << (q - 1))) >> q;
    return e < 0 ? -level : level;
}

int value_size(int v) {
    if (v == 0) return 0;
    for (int s = 1;; s++) {
        if (v >= -(1 << (s - 1)) && v <= (1 << (s - 1)) - 1) return s;
    }
}

int map_pred(int a, int b, int c) {
    if (c >= std::max(a, b)) return std::min(a, b);
    if (c <= std::min(a, b)) return std::max(a, b);
    return a + b - c;
}

// Colour history with move-to-front updates. Group n sees it after group n - 3.
struct History {
    std::vector<Pixel> entry;  // entry 0 first, valid entries only
    std::deque<std::array<Pixel, 3>> pending;

    void clear() {
        entry.clear();
        pending.clear();
    }
    void apply(const Pixel& p) {
        auto it = std::find(entry.begin(), entry.end(), p);
        if (it != entry.end()) entry.erase(it);
        else if (entry.size() == 32) entry.pop_back();
        entry.insert(entry.begin(), p);
    }
    void before_group() {
        while (pending.size() > 2) {
            for (const Pixel& p : pending.front()) apply(p);
            pending.pop_front();
        }
    }
};

int model_shift(const Config& cfg, int qp, int k) {
    if (k == 0) return std::min(qp >> 1, cfg.bits[0] - 1);
    return std::min((qp + 1) >> 1, cfg.bits[k] - 1);
}

// MODEL OF ONE FRAME
// Follows the text of the bitstream and rate-control notes group by group.
void model_frame(const Config& cfg, int parity, const std::vector<std::vector<Pixel>>& bus_lines,
                 std::deque<Record>& out) {
    const int W = cfg.width, G = cfg.groups;
    std::vector<Pixel> prev_line(W);
    History history;
    int fraction = 0;
    for (int line = 0; line < cfg.frame_height; line++) {
        int l = line % cfg.slice_height;
        if (l == 0) {
            fraction = 0;
            history.clear();
        }
        std::vector<Pixel> src(3 * G);
        for (int x = 0; x < 3 * G; x++) src[x] = color_forward(cfg, bus_lines[line][std::min(x, W - 1)]);
        auto prev = [&](int x) { return prev_line[std::min(x, W - 1)]; };
        std::vector<Pixel> rec(3 * G);

        long wb = long(W) * cfg.bpp_x16;
        int budget = int(((l + 1) * wb) / 16 - (l * wb) / 16);

        // raw flatness of group n against the last pixel of group n - 1
        std::vector<int> flat_raw(G + 1, 0);
        for (int n = 1; n < G; n++) {
            std::vector<Pixel> four = {src[3 * n - 1], src[3 * n], src[3 * n + 1], src[3 * n + 2]};
            int ymax = 0;
            for (auto& p : four) ymax = std::max(ymax, p[0]);
            int thr = cfg.pq_en ? cfg.pq_thr[ymax >> (cfg.bits[0] - 3)] : cfg.flat_th;
            bool flat = true;
            for (int k = 0; k < 3; k++) {
                int hi = four[0][k], lo = four[0][k];
                for (auto& p : four) hi = std::max(hi, p[k]), lo = std::min(lo, p[k]);
                if (hi - lo > thr) flat = false;
            }
            flat_raw[n] = flat;
        }

        std::vector<int> full(G), con(G), drain(G), coarse(G), flag(G), qps(G);
        int drain_sum = 0;
        int last_size[3] = {0, 0, 0}, last_shift[3] = {0, 0, 0};
        auto full_at = [&](int n) { return n < 0 ? cfg.init_offset : full[n]; };
        auto con_at = [&](int n) { return n < 0 ? 0 : con[n]; };
        auto drain_at = [&](int n) { return n < 0 ? 0 : drain[n]; };

        for (int n = 0; n < G; n++) {
            int pixels = (n == G - 1) ? cfg.last_pixels : 3;
            int t = pixels * cfg.bpp_x16 + fraction;
            drain[n] = t >> 4;
            fraction = t & 15;
            drain_sum += drain[n];

            // QP
            int frc = full_at(n - 2) + cfg.ramp_step * std::max(0, n - G + 33);
            int region = 0;
            for (int k = 0; k < 15; k++) region += frc >= cfg.rc_th[k];
            int act = con_at(n - 2) >= cfg.act_th ? cfg.act_delta : 0;
            flag[n] = (n > 0 && !coarse[n - 1]) ? flat_raw[n] : 0;
            int flat = flag[n] ? cfg.flat_delta : 0;
            int qp = std::clamp(cfg.qp_base + cfg.rc_ofs[region] + act - flat, 0, cfg.qp_max);

            // forced coarse
            int xp = n == 0 ? 0 : coarse[n - 1] ? 18 : cfg.worst;
            int a = std::max(0, full_at(n - 2) + xp - drain_at(n - 1));
            int e = a + cfg.worst - drain[n];
            bool free = e <= cfg.model_size &&
                        e + 18 * (G - 1 - n) - (budget - drain_sum) <= cfg.init_offset - cfg.flush;
            coarse[n] = !free;

            qps[n] = qp;
            history.before_group();

            int mid[3], maxv[3];
            for (int k = 0; k < 3; k++) {
                mid[k] = 1 << (cfg.bits[k] - 1);
                maxv[k] = (1 << cfg.bits[k]) - 1;
            }
            // DPCM prediction on a given current line
            auto dpcm_pred = [&](const std::vector<Pixel>& cur, int x, int k) {
                if (l == 0) return x == 0 ? mid[k] : cur[x - 1][k];
                if (x == 0) return prev(0)[k];
                return map_pred(cur[x - 1][k], prev(x)[k], prev(x - 1)[k]);
            };
            auto bp_pred = [&](const std::vector<Pixel>& cur, int x, int o, int k) {
                if (x == 0) return l == 0 ? mid[k] : prev(0)[k];
                return cur[std::max(x - o, 0)][k];
            };

            Record r;
            r.qp = qp;
            int shift[3];
            int mode = 3;
            int offset = 1;
            int index[3] = {0, 0, 0};
            if (!coarse[n]) {
                for (int k = 0; k < 3; k++) shift[k] = model_shift(cfg, qp, k);
                // ICH: every pixel needs an entry within the threshold in every component
                bool ich_ok = cfg.ich_en != 0;
                for (int i = 0; i < 3 && ich_ok; i++) {
                    const Pixel& p = src[3 * n + i];
                    int best = -1, best_sad = 0;
                    for (int j = 0; j < int(history.entry.size()); j++) {
                        bool within = true;
                        int sad = 0;
                        for (int k = 0; k < 3; k++) {
                            int d = std::abs(history.entry[j][k] - p[k]);
                            within = within && d <= ((1 << shift[k]) >> cfg.ich_shift);
                            sad += d;
                        }
                        if (within && (best < 0 || sad < best_sad)) best = j, best_sad = sad;
                    }
                    ich_ok = best >= 0;
                    index[i] = std::max(best, 0);
                }
                // estimates at QP(n - 1), QP(0) for group 0
                int est_qp = n == 0 ? qp : qps[n - 1];
                auto estimate = [&](int header, int o) {
                    int cost = header;
                    for (int k = 0; k < 3; k++) {
                        int s = 0;
                        for (int i = 0; i < 3; i++) {
                            int x = 3 * n + i;
                            int p = o == 0 ? dpcm_pred(src, x, k) : bp_pred(src, x, o, k);
                            s = std::max(s, value_size(quantize(src[x][k] - p, model_shift(cfg, est_qp, k))));
                        }
                        cost += 3 * s;
                    }
                    return cost;
                };
                int best_sad = -1;
                for (int o = 1; o <= 9; o++) {
                    int sad = 0;
                    for (int i = 0; i < 3; i++)
                        for (int k = 0; k < 3; k++)
                            sad += std::abs(src[3 * n + i][k] - bp_pred(src, 3 * n + i, o, k));
                    if (best_sad < 0 || sad < best_sad) best_sad = sad, offset = o;
                }
                int dpcm_cost = estimate(2, 0), bp_cost = estimate(7, offset);
                int best_cost = dpcm_cost;
                mode = 0;
                if (ich_ok && 18 <= best_cost) best_cost = 18, mode = 2;
                if (cfg.bp_en && bp_cost < best_cost) mode = 1;
            } else {
                for (int k = 0; k < 3; k++) shift[k] = cfg.bits[k] - 1;
            }
            r.mode = mode;
            for (int k = 0; k < 3; k++) r.shift[k] = shift[k];
            if (mode == 1) r.bp_offset = offset;
            if (mode == 2)
                for (int i = 0; i < 3; i++) r.ich_index[i] = index[i];

            // prediction loop
            for (int j = 0; j < 3; j++) {
                int x = 3 * n + j;
                if (mode == 2) {
                    rec[x] = history.entry[index[j]];
                    continue;
                }
                for (int k = 0; k < 3; k++) {
                    int p = mode == 1 ? bp_pred(rec, x, offset, k) : dpcm_pred(rec, x, k);
                    int err = src[x][k] - p;
                    int v = quantize(err, shift[k]);
                    if (mode == 3) v = std::clamp(v, -1, 1);
                    rec[x][k] = std::clamp(p + v * (1 << shift[k]), 0, maxv[k]);
                    r.residual[k][j] = v;
                }
            }
            history.pending.push_back({rec[3 * n], rec[3 * n + 1], rec[3 * n + 2]});

            // sizes and lengths
            int content[3];
            for (int k = 0; k < 3; k++) {
                if (mode == 3) {
                    content[k] = 6;
                    continue;
                }
                if (mode == 2) {
                    content[k] = k == 0 ? 8 : 5;
                    continue;
                }
                int s = 0;
                for (int j = 0; j < 3; j++) s = std::max(s, value_size(r.residual[k][j]));
                int q = shift[k];
                int smax = q == 0 ? cfg.bits[k] + 1 : cfg.bits[k] - q + 2;
                int ps = std::clamp(last_size[k] + last_shift[k] - q, 0, smax);
                int d = s - ps;
                int z = d >= 0 ? 2 * d : -2 * d - 1;
                content[k] = z + 1 + 3 * s + (k == 0 ? (mode == 1 ? 7 : 2) : 0);
                r.size[k] = s;
                r.pred_size[k] = ps;
                last_size[k] = s;
                last_shift[k] = q;
            }
            con[n] = content[0] + content[1] + content[2];
            int pre = full_at(n - 1) + con[n] - drain[n];
            int u = std::max(0, -pre);
            full[n] = pre + u;
            r.stuff[1] = r.stuff[2] = u / 3;
            r.stuff[0] = u - 2 * (u / 3);
            for (int k = 0; k < 3; k++) r.elem_len[k] = content[k] + r.stuff[k];
            r.line_first = n == 0;
            r.line_last = n == G - 1;
            r.row_first = l == 0;
            r.frame_first = n == 0 && line == 0;
            r.parity = parity;
            out.push_back(r);
        }
        // header flag of group n is the flatness flag of group n + 1
        for (int n = 0; n < G; n++) {
            out[out.size() - G + n].flat_next = (n == G - 1) ? 0 : flag[n + 1];
        }
        for (int x = 0; x < W; x++) prev_line[x] = rec[x];
        if (fraction != ((l + 1) * wb) % 16) {
            std::printf("model: drain fraction disagrees with B(L)\n");
            std::exit(2);
        }
    }
}

// PIXEL CONTENT
std::vector<std::vector<Pixel>> make_frame(const Config& cfg, std::mt19937& rng, int style) {
    std::vector<std::vector<Pixel>> lines(cfg.frame_height, std::vector<Pixel>(cfg.width));
    int maxv = (1 << cfg.bd) - 1;
    std::uniform_int_distribution<int> any(0, maxv);
    std::uniform_int_distribution<int> small(-3, 3);
    Pixel base = {any(rng), any(rng), any(rng)};
    // A few colours with small variations, so the colour history finds near and exact matches.
    std::vector<Pixel> palette(5);
    for (auto& colour : palette) colour = {any(rng), any(rng), any(rng)};
    std::uniform_int_distribution<int> pick(0, int(palette.size()) - 1);
    std::uniform_int_distribution<int> tiny(-1, 1);
    for (int y = 0; y < cfg.frame_height; y++) {
        for (int x = 0; x < cfg.width; x++) {
            Pixel p;
            int zone = (x / 24 + y + style) % 5;
            int colour = pick(rng);
            bool jitter = pick(rng) == 0;
            for (int k = 0; k < 3; k++) {
                int v;
                if (zone == 0) v = base[k];                                   // flat
                else if (zone == 1) v = base[k] + small(rng);                  // nearly flat
                else if (zone == 2) v = (base[k] + x * (k + 1) * 3 + y * 5);  // gradient
                else if (zone == 3) v = palette[colour][k] + (jitter ? tiny(rng) : 0);  // text
                else v = any(rng);                                            // noise
                v = std::clamp(v, 0, maxv);
                // upper bits of the field are ignored by the encoder
                p[k] = v | ((style & 1) ? (0xfff & ~maxv & 0xa5a) : 0);
            }
            lines[y][x] = p;
        }
    }
    return lines;
}

// DUT DRIVER
struct Bench {
    Vtb_enc_core* top;
    VerilatedContext* ctx;
    uint64_t cycles = 0;
#ifdef TRACE
    VerilatedVcdC* vcd = nullptr;
    ~Bench() {
        if (vcd) vcd->close();
        delete vcd;
    }
#endif

    void tick() {
        top->clk = 0;
        top->eval();
#ifdef TRACE
        if (vcd) vcd->dump(ctx->time());
#endif
        ctx->timeInc(1);
        top->clk = 1;
        top->eval();
#ifdef TRACE
        if (vcd) vcd->dump(ctx->time());
#endif
        ctx->timeInc(1);
        cycles++;
    }

    void write_cfg(int bank, int addr, int data) {
        top->cfg_we = 1;
        top->cfg_bank_sel = bank;
        top->cfg_addr = addr;
        top->cfg_data = uint32_t(data);
        tick();
        top->cfg_we = 0;
    }

    void load(int bank, const Config& c) {
        load_config(c, [&](int addr, int data) { write_cfg(bank, addr, data); });
    }
};

uint32_t field(const uint32_t* words, int lsb, int width) {
    uint32_t v = 0;
    for (int i = 0; i < width; i++) {
        int bit = lsb + i;
        v |= ((words[bit / 32] >> (bit % 32)) & 1u) << i;
    }
    return v;
}

int sext(uint32_t v, int width) { return int(v << (32 - width)) >> (32 - width); }

Record read_record(Vtb_enc_core* top) {
    Record r;
    r.mode = top->grp_mode;
    r.bp_offset = top->grp_bp_offset;
    for (int i = 0; i < 3; i++) r.ich_index[i] = (top->grp_ich_index >> (5 * i)) & 31;
    r.flat_next = top->grp_flat_next;
    r.qp = top->grp_qp;
    for (int k = 0; k < 3; k++) {
        r.shift[k] = (top->grp_shift >> (4 * k)) & 15;
        r.size[k] = (top->grp_size >> (4 * k)) & 15;
        r.pred_size[k] = (top->grp_pred_size >> (4 * k)) & 15;
        r.stuff[k] = (top->grp_stuff >> (6 * k)) & 63;
        r.elem_len[k] = (top->grp_elem_len >> (7 * k)) & 127;
        for (int j = 0; j < 3; j++) {
            r.residual[k][j] = sext(field(top->grp_residual.data(), 15 * (3 * k + j), 15), 15);
        }
    }
    r.line_first = (top->grp_flags >> 5) & 1;
    r.line_last = (top->grp_flags >> 4) & 1;
    r.row_first = (top->grp_flags >> 3) & 1;
    r.frame_first = (top->grp_flags >> 2) & 1;
    r.parity = (top->grp_flags >> 1) & 1;
    return r;
}

bool same(const Record& e, const Record& g, std::string& what) {
    char buf[256];
    auto check = [&](const char* name, int exp, int got) {
        if (exp != got && what.empty()) {
            std::snprintf(buf, sizeof buf, "%s expected %d got %d", name, exp, got);
            what = buf;
        }
    };
    check("mode", e.mode, g.mode);
    if (e.mode == 1) check("bp_offset", e.bp_offset, g.bp_offset);
    if (e.mode == 2)
        for (int i = 0; i < 3; i++) check("ich_index", e.ich_index[i], g.ich_index[i]);
    check("qp", e.qp, g.qp);
    check("flat_next", e.flat_next, g.flat_next);
    for (int k = 0; k < 3; k++) {
        check("shift", e.shift[k], g.shift[k]);
        if (e.mode == 0 || e.mode == 1) {
            check("size", e.size[k], g.size[k]);
            check("pred_size", e.pred_size[k], g.pred_size[k]);
        }
        check("stuff", e.stuff[k], g.stuff[k]);
        check("elem_len", e.elem_len[k], g.elem_len[k]);
        for (int j = 0; j < 3; j++) check("residual", e.residual[k][j], g.residual[k][j]);
    }
    check("line_first", e.line_first, g.line_first);
    check("line_last", e.line_last, g.line_last);
    check("row_first", e.row_first, g.row_first);
    check("frame_first", e.frame_first, g.frame_first);
    check("parity", e.parity, g.parity);
    return what.empty();
}

}  // namespace

int main(int argc, char** argv) {
    VerilatedContext ctx;
    ctx.commandArgs(argc, argv);
    unsigned seed = 1;
    int max_width = 0;
    int stall_given = -1;  // stall percentage of every case, in place of the drawn one
    for (int i = 1; i < argc; i++) {
        std::string arg(argv[i]);
        if (arg.rfind("+seed=", 0) == 0) seed = unsigned(std::stoul(arg.substr(6)));
        if (arg.rfind("+max_width=", 0) == 0) max_width = std::stoi(arg.substr(11));
        if (arg.rfind("+stall_pct=", 0) == 0) stall_given = std::stoi(arg.substr(11));
    }
    if (max_width == 0) {
        std::printf("FAIL: +max_width= must give the MAX_SLICE_WIDTH of the build\n");
        return 1;
    }
    std::mt19937 rng(seed);
#ifdef TRACE
    ctx.traceEverOn(true);
#endif
    Vtb_enc_core top(&ctx);
    Bench bench{&top, &ctx};
#ifdef TRACE
    bench.vcd = new VerilatedVcdC;
    top.trace(bench.vcd, 99);
    bench.vcd->open("tb_enc_core.vcd");
#endif

    // Bank 0 and bank 1 hold different formats and alternate by frame.
    std::vector<std::pair<Config, Config>> cases = {
        {make_config(8, 0, 288, 128, 0), make_config(10, 1, 290, 160, 0)},
        {make_config(12, 0, 292, 136, 1), make_config(8, 1, 296, 288, 0)},
        {make_config(10, 0, 294, 200, 0), make_config(12, 1, 288, 128, 0)},
    };
    cases[0].first.slice_height = 1;
    cases[1].second.slice_height = 4;
    cases[2].first.frame_height = 6;
    cases[2].first.slice_height = 3;
    // A small model with a low initial offset at a high rate drives the fullness to zero, so
    // stuffing and the low regions are reached.
    cases.push_back({make_config(8, 1, 288, 288, 0), make_config(10, 0, 292, 240, 1)});
    for (Config* c : {&cases[3].first, &cases[3].second}) {
        c->init_offset = c->flush + 18 + 40;
        c->model_size = c->init_offset + c->worst + 600;
        for (int k = 0; k < 15; k++) c->rc_th[k] = 40 * (k + 1);
    }
    // The widest slice of the build fills the line buffer to its last word.
    cases.push_back({make_config(10, 0, max_width, 160, 0), make_config(8, 0, max_width, 128, 0)});
    cases[4].first.frame_height = cases[4].second.frame_height = 3;
    // BP and ICH: both, one of them alone, and every ICH_SHIFT. Case 0 stays DPCM only.
    auto modes = [](Config& c, int bp, int ich, int shift) {
        c.bp_en = bp;
        c.ich_en = ich;
        c.ich_shift = shift;
    };
    modes(cases[1].first, 1, 1, 1);
    modes(cases[1].second, 1, 1, 2);
    modes(cases[2].first, 1, 0, 1);
    modes(cases[2].second, 0, 1, 0);
    modes(cases[3].first, 1, 1, 3);
    modes(cases[3].second, 1, 1, 0);
    modes(cases[4].first, 1, 1, 1);
    modes(cases[4].second, 1, 1, 1);

    top.rst_n = 0;
    top.clk = 0;
    top.stall_next = 0;
    top.in_valid = 0;
    bench.tick();
    bench.tick();
    top.rst_n = 1;

    int groups_checked = 0, coarse_seen = 0, flat_seen = 0, stuff_seen = 0, full_rate_runs = 0;
    int bp_seen = 0, ich_seen = 0;
    int frame = 0;
    for (auto& banks : cases) {
        bench.load(0, banks.first);
        bench.load(1, banks.second);
        std::deque<Record> expected;
        struct Beat {
            Pixel pix;
            int frame_first, line_first, line_last, parity;
        };
        std::deque<Beat> beats;
        for (int f = 0; f < 4; f++, frame++) {
            int parity = frame & 1;
            const Config& cfg = parity ? banks.second : banks.first;
            auto lines = make_frame(cfg, rng, f);
            model_frame(cfg, parity, lines, expected);
            for (int y = 0; y < cfg.frame_height; y++) {
                for (int x = 0; x < cfg.width; x++) {
                    beats.push_back({lines[y][x], y == 0 && x == 0, x == 0, x == cfg.width - 1, parity});
                }
            }
        }
        // Drive with random input gaps and random stalls, one pixel a cycle at best.
        std::uniform_int_distribution<int> pct(0, 99);
        int valid_pct = pct(rng) < 50 ? 100 : 85;
        int stall_pct = pct(rng) < 50 ? 0 : 10;
        if (stall_given >= 0) stall_pct = stall_given;
        uint64_t idle = 0;
        uint64_t start = bench.cycles;
        size_t case_groups = expected.size();
        while (!expected.empty()) {
            bool drive = !beats.empty() && pct(rng) < valid_pct;
            top.in_valid = drive;
            if (drive) {
                const Beat& b = beats.front();
                top.in_f0 = b.pix[0];
                top.in_f1 = b.pix[1];
                top.in_f2 = b.pix[2];
                top.in_frame_first = b.frame_first;
                top.in_line_first = b.line_first;
                top.in_line_last = b.line_last;
                top.in_parity = b.parity;
            }
            top.stall_next = pct(rng) < stall_pct;
            top.clk = 0;
            top.eval();
            bool take_pixel = drive && top.in_ready;
            bool take_group = top.grp_valid && !top.stall;
            Record got;
            if (take_group) got = read_record(&top);
            bench.tick();
            if (take_pixel) beats.pop_front();
            if (take_group) {
                std::string what;
                if (!same(expected.front(), got, what)) {
                    std::printf("FAIL seed %u group %d: %s\n", seed, groups_checked, what.c_str());
                    return 1;
                }
                coarse_seen += got.mode == 3;
                bp_seen += got.mode == 1;
                ich_seen += got.mode == 2;
                flat_seen += got.flat_next;
                stuff_seen += (got.stuff[0] + got.stuff[1] + got.stuff[2]) > 0;
                expected.pop_front();
                groups_checked++;
                idle = 0;
            } else if (++idle > 2000) {
                std::printf("FAIL seed %u: no group for 2000 cycles, %zu expected\n", seed, expected.size());
                return 1;
            }
        }
        // Without gaps or stalls every group takes three cycles, line and frame ends included.
        uint64_t spent = bench.cycles - start;
        if (valid_pct == 100 && stall_pct == 0 && spent > 3 * case_groups + 32) {
            std::printf("FAIL seed %u: %zu groups took %llu cycles\n", seed, case_groups,
                        (unsigned long long)spent);
            return 1;
        }
        if (valid_pct == 100 && stall_pct == 0) full_rate_runs++;
    }

    // A run that never meets the cases it is meant to exercise is not a pass.
    if (coarse_seen == 0 || flat_seen == 0 || stuff_seen == 0 || bp_seen == 0 || ich_seen == 0) {
        std::printf("FAIL seed %u: coverage coarse %d flat %d stuffed %d BP %d ICH %d\n", seed,
                    coarse_seen, flat_seen, stuff_seen, bp_seen, ich_seen);
        return 1;
    }
    top.final();
    std::printf("PASS seed %u: %d groups, %d coarse, %d BP, %d ICH, %d flat headers, %d stuffed, %d full-rate runs, %llu cycles\n",
                seed, groups_checked, coarse_seen, bp_seen, ich_seen, flat_seen, stuff_seen,
                full_rate_runs, (unsigned long long)bench.cycles);
    return 0;
}
