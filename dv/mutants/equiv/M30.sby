[tasks]
small
large

[options]
mode prove
depth 2

[engines]
smtbmc boolector

[script]
small: read_slang hsr_pkg.sv hsr_fifo.sv hsr_raster_out.sv mutant.sv M30.sv --top hsr_raster_out_miter -G NUM_SLICES=2 -G PIXELS_PER_BEAT=2 -G MAX_SLICE_WIDTH=1280
large: read_slang hsr_pkg.sv hsr_fifo.sv hsr_raster_out.sv mutant.sv M30.sv --top hsr_raster_out_miter
prep -top hsr_raster_out_miter

[files]
{root}/rtl/hsr_pkg.sv
{root}/rtl/hsr_fifo.sv
{root}/rtl/hsr_raster_out.sv
{mutant}
{root}/dv/mutants/equiv/M30.sv
