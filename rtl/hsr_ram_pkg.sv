// Macro shapes of the RAM wrappers and the choice of shape for an array.
package hsr_ram_pkg;

  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned MACRO_OVERHEAD_BITS = 8192;

  // SINGLE-PORT SHAPES
  localparam int unsigned SP_SHAPES = 5;
  localparam int unsigned SP_256X256 = 0;
  localparam int unsigned SP_64X256 = 1;
  localparam int unsigned SP_2048X39 = 2;
  localparam int unsigned SP_256X32 = 3;
  localparam int unsigned SP_128X64 = 4;

  // REGISTER FILE SHAPES
  localparam int unsigned RF_SHAPES = 3;
  localparam int unsigned RF_128X64 = 0;
  localparam int unsigned RF_64X64 = 1;
  localparam int unsigned RF_32X46 = 2;

  function automatic int unsigned shape_depth(input bit regfile, input int unsigned shape);
    if (regfile) begin
      case (shape)
        RF_128X64: return 128;
        RF_64X64:  return 64;
        default:   return 32;
      endcase
    end
    case (shape)
      SP_256X256: return 256;
      SP_64X256:  return 64;
      SP_2048X39: return 2048;
      SP_256X32:  return 256;
      default:    return 128;
    endcase
  endfunction

  function automatic int unsigned shape_width(input bit regfile, input int unsigned shape);
    if (regfile) begin
      case (shape)
        RF_128X64: return 64;
        RF_64X64:  return 64;
        default:   return 46;
      endcase
    end
    case (shape)
      SP_256X256: return 256;
      SP_64X256:  return 256;
      SP_2048X39: return 39;
      SP_256X32:  return 32;
      default:    return 64;
    endcase
  endfunction

  function automatic int unsigned shape_tiles(input bit regfile, input int unsigned shape,
                                              input int unsigned depth, input int unsigned width);
    int unsigned rows;
    int unsigned cols;
    rows = (depth + shape_depth(regfile, shape) - 1) / shape_depth(regfile, shape);
    cols = (width + shape_width(regfile, shape) - 1) / shape_width(regfile, shape);
    return rows * cols;
  endfunction

  function automatic int unsigned shape_bits(input bit regfile, input int unsigned shape,
                                             input int unsigned depth, input int unsigned width);
    return shape_tiles(regfile, shape, depth, width) *
        (shape_depth(regfile, shape) * shape_width(regfile, shape) + MACRO_OVERHEAD_BITS);
  endfunction

  // Least macro bits for the array, each macro counted as 8,192 extra bits for its ring and
  // pins, so a few large macros beat many small ones of the same capacity.
  function automatic int unsigned best_shape(input bit regfile, input int unsigned depth,
                                             input int unsigned width);
    int unsigned best;
    int unsigned bits;
    best = 0;
    for (int unsigned shape = 1; shape < (regfile ? RF_SHAPES : SP_SHAPES); shape++) begin
      bits = shape_bits(regfile, shape, depth, width);
      if (bits < shape_bits(
              regfile, best, depth, width
          ) || (bits == shape_bits(
              regfile, best, depth, width
          ) && shape_tiles(
              regfile, shape, depth, width
          ) < shape_tiles(
              regfile, best, depth, width
          ))) begin
        best = shape;
      end
    end
    return best;
  endfunction

endpackage
