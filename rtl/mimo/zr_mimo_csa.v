// Carry-save compressor tree

module zr_mimo_csa #(
    parameter integer N_IN  = 3,
    parameter integer N_OUT = 2,
    parameter integer WIDTH = 8
) (
    in_vec,
    out_vec
);

  input wire [N_IN*WIDTH-1:0] in_vec;
  output wire [N_OUT*WIDTH-1:0] out_vec;

  localparam integer MAX_LEVELS = 32;

  // Count vectors at a level
  function automatic integer level_size;
    input integer level;
    integer step;
    begin
      level_size = N_IN;
      for (step = 0; step < MAX_LEVELS; step = step + 1) begin
        if (step < level && level_size > N_OUT) begin
          level_size = (level_size / 3) * 2 + (level_size % 3);
        end
      end
    end
  endfunction

  // Count levels until the tree is narrow enough
  function automatic integer level_count;
    input integer count;
    integer step;
    integer size;
    begin
      level_count = 0;
      size = count;
      for (step = 0; step < MAX_LEVELS; step = step + 1) begin
        if (size > N_OUT) begin
          size = (size / 3) * 2 + (size % 3);
          level_count = step + 1;
        end
      end
    end
  endfunction

  localparam integer LEVELS = level_count(N_IN);
  localparam integer LAST_SIZE = level_size(LEVELS);

  genvar level;
  genvar node;

  // Compress three vectors into two per group
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer SIZE = level_size(level);
      localparam integer PREV = (level == 0) ? 0 : level_size(level - 1);
      localparam integer GROUPS = PREV / 3;

      for (node = 0; node < SIZE; node = node + 1) begin : g_node
        wire [WIDTH-1:0] value;

        if (level == 0) begin : g_load
          assign value = in_vec[node*WIDTH+:WIDTH];
        end else if (node >= 2 * GROUPS) begin : g_pass
          assign value = g_level[level-1].g_node[node+GROUPS].value;
        end else if (node % 2 == 0) begin : g_sum
          assign value = g_level[level-1].g_node[3*(node/2)].value
              ^ g_level[level-1].g_node[3*(node/2)+1].value
              ^ g_level[level-1].g_node[3*(node/2)+2].value;
        end else begin : g_carry
          wire [WIDTH-2:0] a;
          wire [WIDTH-2:0] b;
          wire [WIDTH-2:0] c;

          assign a = g_level[level-1].g_node[3*(node/2)].value[WIDTH-2:0];
          assign b = g_level[level-1].g_node[3*(node/2)+1].value[WIDTH-2:0];
          assign c = g_level[level-1].g_node[3*(node/2)+2].value[WIDTH-2:0];
          assign value = {(a & b) | (a & c) | (b & c), 1'b0};
        end
      end
    end
  endgenerate

  // Pad the output
  generate
    for (node = 0; node < N_OUT; node = node + 1) begin : g_out
      if (node < LAST_SIZE) begin : g_take
        assign out_vec[node*WIDTH+:WIDTH] = g_level[LEVELS].g_node[node].value;
      end else begin : g_zero
        assign out_vec[node*WIDTH+:WIDTH] = {WIDTH{1'b0}};
      end
    end
  endgenerate

endmodule
