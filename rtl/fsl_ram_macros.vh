// platform macros: single-port rams, then one-read one-write register files
localparam SRAM_FIRST = 0;
localparam SRAM_LAST = 14;
localparam REGFILE_FIRST = 15;
localparam REGFILE_LAST = 17;

function integer macro_depth;
  input integer index;
  begin
    case (index)
      0, 1, 2, 3, 10, 11, 16: macro_depth = 64;
      4, 17: macro_depth = 128;
      5, 6, 7, 12, 13: macro_depth = 256;
      8: macro_depth = 2048;
      9, 15: macro_depth = 32;
      default: macro_depth = 512;
    endcase
  end
endfunction

function integer macro_width;
  input integer index;
  begin
    case (index)
      0: macro_width = 21;
      1: macro_width = 25;
      2: macro_width = 28;
      3, 7: macro_width = 256;
      4, 12, 16, 17: macro_width = 64;
      5: macro_width = 32;
      6: macro_width = 34;
      8: macro_width = 39;
      9, 15: macro_width = 46;
      10: macro_width = 20;
      11: macro_width = 22;
      13: macro_width = 128;
      default: macro_width = 8;
    endcase
  end
endfunction

// fewest macro bits, then fewest macros, among the indices first to last
function integer pick_macro;
  input integer first;
  input integer last;
  input integer depth;
  input integer width;
  integer index;
  integer tiles;
  integer bits;
  integer best_tiles;
  integer best_bits;
  begin
    pick_macro = first;
    best_tiles = 0;
    best_bits  = 0;
    for (index = first; index <= last; index = index + 1) begin
      tiles = ((depth + macro_depth(index) - 1) / macro_depth(index)) *
          ((width + macro_width(index) - 1) / macro_width(index));
      bits = tiles * macro_depth(index) * macro_width(index);
      if (index == first || bits < best_bits || (bits == best_bits && tiles < best_tiles)) begin
        pick_macro = index;
        best_tiles = tiles;
        best_bits  = bits;
      end
    end
  end
endfunction
