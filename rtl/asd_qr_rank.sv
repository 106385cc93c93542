// Stable ascending order of the column sort keys, as a layer permutation.
module asd_qr_rank
  import asd_pkg::*;
#(
    localparam int KEY_W = 24
) (
    input  logic  [MAX_LAYERS-1:0][KEY_W-1:0] rank_key_s3,  // {inactive, norm} by column
    output perm_t                             rank_perm_s3
);

  // RANK
  always_comb begin
    rank_perm_s3 = '0;
    for (int c = 0; c < MAX_LAYERS; c++) begin
      logic [1:0] rank;
      rank = '0;
      for (int j = 0; j < MAX_LAYERS; j++) begin
        if ((rank_key_s3[j] < rank_key_s3[c]) ||
            ((rank_key_s3[j] == rank_key_s3[c]) && (j < c))) begin
          rank = rank + 1'b1;
        end
      end
      rank_perm_s3[rank] = rank_perm_s3[rank] | 2'(c);
    end
  end

endmodule
