// RAM macro shapes

package gw_ram_pkg;

  // Arrays up to this size stay in flops
  localparam int FLOP_MAX_BITS = 4096;

  // Placement halo around every macro
  localparam longint HALO_NM = 2000;

  // Macro families: fakeram7 single-port and fakeregfile one-read one-write
  typedef enum int {
    RAM_1P = 0,
    RAM_2P = 1
  } ram_kind_e;

  function automatic int shape_count(ram_kind_e kind);
    return (kind == RAM_1P) ? 9 : 3;
  endfunction

  function automatic int shape_depth(ram_kind_e kind, int shape);
    if (kind == RAM_1P) begin
      case (shape)
        0: return 256;
        1: return 256;
        2: return 256;
        3: return 64;
        4: return 128;
        5: return 2048;
        6: return 64;
        7: return 64;
        default: return 64;
      endcase
    end else begin
      case (shape)
        0: return 128;
        1: return 64;
        default: return 32;
      endcase
    end
  endfunction

  function automatic int shape_width(ram_kind_e kind, int shape);
    if (kind == RAM_1P) begin
      case (shape)
        0: return 256;
        1: return 32;
        2: return 34;
        3: return 256;
        4: return 64;
        5: return 39;
        6: return 21;
        7: return 25;
        default: return 28;
      endcase
    end else begin
      case (shape)
        0: return 64;
        1: return 64;
        default: return 46;
      endcase
    end
  endfunction

  // Footprint in nm squared, with the placement halo on every side
  function automatic longint shape_area(ram_kind_e kind, int shape);
    longint x_nm;
    longint y_nm;
    if (kind == RAM_1P) begin
      case (shape)
        0: begin
          x_nm = 33250;
          y_nm = 84000;
        end
        1: begin
          x_nm = 8360;
          y_nm = 42000;
        end
        2: begin
          x_nm = 8930;
          y_nm = 42000;
        end
        3: begin
          x_nm = 33250;
          y_nm = 46800;
        end
        4: begin
          x_nm = 16720;
          y_nm = 21600;
        end
        5: begin
          x_nm = 20330;
          y_nm = 166600;
        end
        6: begin
          x_nm = 5510;
          y_nm = 11200;
        end
        7: begin
          x_nm = 13110;
          y_nm = 6000;
        end
        default: begin
          x_nm = 14630;
          y_nm = 6000;
        end
      endcase
    end else begin
      case (shape)
        0: begin
          x_nm = 8360;
          y_nm = 33600;
        end
        1: begin
          x_nm = 8360;
          y_nm = 28000;
        end
        default: begin
          x_nm = 6080;
          y_nm = 16800;
        end
      endcase
    end
    return (x_nm + 2 * HALO_NM) * (y_nm + 2 * HALO_NM);
  endfunction

  // Pick the shape that tiles an array in the least area
  function automatic int best_shape(ram_kind_e kind, int depth, int width);
    longint best_cost;
    longint cost;
    int     tiles;
    int     best;
    best = 0;
    best_cost = 0;
    for (int shape = 0; shape < shape_count(kind); shape++) begin
      tiles = ((depth + shape_depth(kind, shape) - 1) / shape_depth(kind, shape)) *
          ((width + shape_width(kind, shape) - 1) / shape_width(kind, shape));
      cost = longint'(tiles) * shape_area(kind, shape);
      if (shape == 0 || cost < best_cost) begin
        best = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
