// Configuration of the unit tests: register fields, derived values and the bank writes.
#pragma once
#include <algorithm>

struct Config {
    int bd = 8;
    int ycbcr = 0;
    int pq_en = 0;
    int bp_en = 0;
    int ich_en = 0;
    int ich_shift = 1;
    int width = 288;
    int slice_height = 2;
    int frame_height = 4;
    int bpp_x16 = 128;
    int model_size = 8192;
    int init_offset = 6144;
    int qp_base = 5;
    int flat_delta = 4;
    int act_delta = 1;
    int act_th = 48;
    int flat_th = 2;
    int ramp_step = 16;
    int rc_th[15] = {1024, 2048, 3072, 4096, 4608, 5120, 5376, 5632,
                     5888, 6144, 6400, 6656, 6912, 7168, 7680};
    int rc_ofs[16] = {-8, -6, -4, -3, -2, -1, 0, 0, 0, 1, 2, 3, 4, 5, 6, 8};
    int pq_thr[8] = {1, 1, 2, 2, 4, 6, 8, 12};
    // derived
    int bits[3] = {};
    int groups = 0;
    int last_pixels = 0;
    int worst = 0;
    int flush = 0;
    int qp_max = 0;
    int lmax[3] = {};

    void derive() {
        bits[0] = bd;
        bits[1] = bits[2] = ycbcr ? bd : bd + 1;
        groups = (width + 2) / 3;
        last_pixels = width - 3 * (groups - 1);
        worst = 7;
        flush = 0;
        for (int k = 0; k < 3; k++) {
            worst += 5 * (bits[k] + 1) + 1;
            lmax[k] = std::max(54, 5 * (bits[k] + 1) + 1 + (k == 0 ? 7 : 0));
            flush += lmax[k] + 47;
        }
        qp_max = 2 * bd - 1;
    }
};

inline Config make_config(int bd, int ycbcr, int width, int bpp_x16, int pq_en) {
    Config c;
    c.bd = bd;
    c.ycbcr = ycbcr;
    c.width = width;
    c.bpp_x16 = bpp_x16;
    c.pq_en = pq_en;
    c.qp_base = std::max(0, 2 * bd - 6 - bpp_x16 / 24);
    c.act_th = bpp_x16 * 3 / 8;
    c.flat_th = 2 << (bd - 8);
    for (int k = 0; k < 8; k++) c.pq_thr[k] <<= (bd - 8);
    c.derive();
    return c;
}


// Field addresses follow tb_cfg_banks.sv.
template <typename Write>
void load_config(const Config& c, Write write) {
    write(0, c.bd == 8 ? 0 : c.bd == 10 ? 1 : 2);
    write(1, c.ycbcr);
    write(2, c.pq_en);
    write(3, c.bp_en);
    write(4, c.ich_en);
    write(5, 1);
    write(6, c.width);
    write(7, c.slice_height);
    write(8, c.frame_height);
    write(9, c.bpp_x16);
    write(10, c.model_size);
    write(11, c.init_offset);
    write(12, c.qp_base);
    write(13, c.flat_delta);
    write(14, c.act_delta);
    write(15, c.act_th);
    write(16, c.ich_shift);
    write(17, c.flat_th);
    write(18, c.ramp_step);
    write(19, 0);
    for (int k = 0; k < 15; k++) write(20 + k, c.rc_th[k]);
    for (int k = 0; k < 16; k++) write(40 + k, c.rc_ofs[k] & 63);
    for (int k = 0; k < 8; k++) write(60 + k, c.pq_thr[k]);
    write(70, c.groups);
    write(71, c.last_pixels);
    write(72, c.width * c.bpp_x16);
    for (int k = 0; k < 3; k++) write(73 + k, c.bits[k]);
    for (int k = 0; k < 3; k++) write(76 + k, c.lmax[k]);
    write(79, c.worst);
    write(80, c.flush);
    write(81, c.qp_max);
}
