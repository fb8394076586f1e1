// Number of set bits in a port mask, as an adder tree

module icn_bqm_ones (
    input  wire [14:0] mask,
    output wire [ 3:0] count
);

  wire [1:0] ones_group[0:4];

  genvar group_idx;
  generate
    for (group_idx = 0; group_idx < 5; group_idx = group_idx + 1) begin : g_group
      assign ones_group[group_idx] = {1'b0, mask[3*group_idx]} + {1'b0, mask[3*group_idx+1]}
          + {1'b0, mask[3*group_idx+2]};
    end
  endgenerate

  wire [2:0] ones_pair0 = {1'b0, ones_group[0]} + {1'b0, ones_group[1]};
  wire [2:0] ones_pair1 = {1'b0, ones_group[2]} + {1'b0, ones_group[3]};

  assign count = {1'b0, ones_pair0} + {1'b0, ones_pair1} + {2'b00, ones_group[4]};

endmodule
