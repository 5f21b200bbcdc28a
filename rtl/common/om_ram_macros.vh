// asap7 memory macros
// Each includer uses only the kinds of its own port type, so unused constants are expected here.
/* verilator lint_off UNUSEDPARAM */
localparam OM_FAKERAM7_256X256 = 0;
localparam OM_FAKERAM7_256X32 = 1;
localparam OM_FAKERAM7_2048X39 = 2;
localparam OM_FAKERAM7_64X256 = 3;
localparam OM_FAKERAM7_128X64 = 4;
localparam OM_FAKEREGFILE_128X64 = 5;
localparam OM_FAKEREGFILE_64X64 = 6;
localparam OM_FAKEREGFILE_32X46 = 7;

// single-port macros are kinds 0 to 4, two-port register files 5 to 7
localparam OM_SP_FIRST_KIND = 0;
localparam OM_SP_LAST_KIND = 4;
localparam OM_DP_FIRST_KIND = 5;
localparam OM_DP_LAST_KIND = 7;

localparam OM_FLOP_RAM_MAX_BITS = 4096;
/* verilator lint_on UNUSEDPARAM */

function integer macro_addr_bits(input integer kind);
  case (kind)
    OM_FAKERAM7_256X256: macro_addr_bits = 8;
    OM_FAKERAM7_256X32: macro_addr_bits = 8;
    OM_FAKERAM7_2048X39: macro_addr_bits = 11;
    OM_FAKERAM7_64X256: macro_addr_bits = 6;
    OM_FAKERAM7_128X64: macro_addr_bits = 7;
    OM_FAKEREGFILE_128X64: macro_addr_bits = 7;
    OM_FAKEREGFILE_64X64: macro_addr_bits = 6;
    default: macro_addr_bits = 5;
  endcase
endfunction

function integer macro_data_bits(input integer kind);
  case (kind)
    OM_FAKERAM7_256X256: macro_data_bits = 256;
    OM_FAKERAM7_256X32: macro_data_bits = 32;
    OM_FAKERAM7_2048X39: macro_data_bits = 39;
    OM_FAKERAM7_64X256: macro_data_bits = 256;
    OM_FAKERAM7_128X64: macro_data_bits = 64;
    OM_FAKEREGFILE_128X64: macro_data_bits = 64;
    OM_FAKEREGFILE_64X64: macro_data_bits = 64;
    default: macro_data_bits = 46;
  endcase
endfunction

// Area in um^2 of the LEF outline grown by the 2 um placement halo on every side, so that
// the choice below also weighs the number of macros.
function integer macro_cost(input integer kind);
  case (kind)
    OM_FAKERAM7_256X256: macro_cost = 3278;
    OM_FAKERAM7_256X32: macro_cost = 569;
    OM_FAKERAM7_2048X39: macro_cost = 4151;
    OM_FAKERAM7_64X256: macro_cost = 1892;
    OM_FAKERAM7_128X64: macro_cost = 530;
    OM_FAKEREGFILE_128X64: macro_cost = 465;
    OM_FAKEREGFILE_64X64: macro_cost = 396;
    default: macro_cost = 210;
  endcase
endfunction

function integer macro_count(input integer kind, input integer addr_bits, input integer data_bits);
  integer row_count;
  begin
    row_count   = addr_bits > macro_addr_bits(kind) ? 1 << (addr_bits - macro_addr_bits(kind)) : 1;
    macro_count = row_count * ((data_bits + macro_data_bits(kind) - 1) / macro_data_bits(kind));
  end
endfunction

// Cheapest split of the width into whole macros of one kind and a remainder of another kind,
// returned as main kind * 16 + remainder kind.
function integer macro_split(input integer first_kind, input integer last_kind,
                             input integer addr_bits, input integer data_bits);
  integer main_kind;
  integer rest_kind;
  integer main_bits;
  integer cost;
  integer best_cost;
  begin
    macro_split = first_kind * 16 + first_kind;
    best_cost   = -1;
    for (main_kind = first_kind; main_kind <= last_kind; main_kind = main_kind + 1) begin
      main_bits = (data_bits / macro_data_bits(main_kind)) * macro_data_bits(main_kind);
      for (rest_kind = first_kind; rest_kind <= last_kind; rest_kind = rest_kind + 1) begin
        cost = macro_count(main_kind, addr_bits, main_bits) * macro_cost(main_kind) +
            macro_count(rest_kind, addr_bits, data_bits - main_bits) * macro_cost(rest_kind);
        if (best_cost < 0 || cost < best_cost) begin
          best_cost   = cost;
          macro_split = main_kind * 16 + rest_kind;
        end
      end
    end
  end
endfunction
