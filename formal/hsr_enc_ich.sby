# hsr_enc_ich takes its sizes from hsr_pkg, so the reduced run reads a package of its own below:
# 8 entries of 6-bit pixels instead of 32 of 38 bits, with the unit's own 8-pixel queue. Both
# sizes of the history are proved by k-induction at depth 3; the full size takes about ten
# minutes.
[tasks]
history
history_small
order
lag

[options]
history: mode prove
history: depth 3
history_small: mode prove
history_small: depth 3
order: mode prove
order: depth 4
lag: mode bmc
lag: depth 12

[engines]
history: smtbmc bitwuzla
history_small: smtbmc bitwuzla
order: smtbmc boolector
lag: smtbmc bitwuzla

[script]
history: read_slang hsr_pkg.sv hsr_enc_ich.sv hsr_enc_ich_fv.sv --top hsr_enc_ich_fv -G ORDER=0
history_small: read_slang hsr_pkg_small.sv hsr_enc_ich.sv hsr_enc_ich_fv.sv --top hsr_enc_ich_fv -G ORDER=0
order: read_slang hsr_pkg.sv hsr_enc_ich.sv hsr_enc_ich_fv.sv --top hsr_enc_ich_fv -G ORDER=1
lag: read_slang hsr_pkg.sv hsr_enc_ich.sv hsr_enc_ich_fv.sv --top hsr_enc_ich_fv -G LAG=1
prep -top hsr_enc_ich_fv

[files]
rtl/hsr_pkg.sv
rtl/hsr_enc_ich.sv
formal/hsr_enc_ich_fv.sv

[file hsr_pkg_small.sv]
package hsr_pkg;
  localparam int unsigned LUMA_W = 2;
  localparam int unsigned CHROMA_W = 2;
  localparam int unsigned CPIX_W = LUMA_W + 2 * CHROMA_W;
  localparam int unsigned GROUP_PIXELS = 3;
  localparam int unsigned ICH_ENTRIES = 8;

  typedef struct packed {
    logic [CHROMA_W-1:0] c2;
    logic [CHROMA_W-1:0] c1;
    logic [LUMA_W-1:0]   c0;
  } hsr_cpix_t;
endpackage
