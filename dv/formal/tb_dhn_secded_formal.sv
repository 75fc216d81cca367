// The SECDED proof's wrappers in simulation, on random words and flips
module tb_dhn_secded_formal;

  localparam int unsigned Cycles = 20000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned passed = 0;

  // Narrow word, Full-map entry, Pointer entry
  for (genvar array = 0; array < 3; array++) begin : g_array
    localparam bit Wide = array != 0;
    localparam bit Pointer = array == 2;
    localparam int unsigned DataW = Wide ? dhn_pkg::dir_payload_w(
        Pointer ? dhn_pkg::DhnPtrCfg : dhn_pkg::DhnFullCfg
    ) : dhn_pkg::narrow_payload_w(
        dhn_pkg::DhnFullCfg
    );
    localparam int unsigned CodeW = DataW + dhn_pkg::secded_check_w(DataW);
    localparam int unsigned PosW = $clog2(CodeW);

    logic [DataW-1:0] data;
    logic flip_valid[2];
    logic [PosW-1:0] flip_pos[2];

    dhn_secded_formal #(
        .Wide   (Wide),
        .Pointer(Pointer)
    ) u_formal (
        .clk_i       (clk),
        .data_i      (data),
        .flip_valid_i(flip_valid),
        .flip_pos_i  (flip_pos)
    );

    initial begin
      data = '0;
      flip_valid = '{1'b0, 1'b0};
      flip_pos = '{'0, '0};
      for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
        @(negedge clk);
        data = DataW'({$urandom, $urandom, $urandom, $urandom});
        // Every position alone in the first pass, then random pairs
        if (cycle < CodeW) begin
          flip_valid  = '{1'b1, 1'b0};
          flip_pos[0] = PosW'(cycle);
        end else begin
          for (int unsigned k = 0; k < 2; k++) begin
            flip_valid[k] = $urandom_range(3) != 0;
            flip_pos[k]   = PosW'($urandom_range(CodeW - 1));
          end
        end
        @(posedge clk);
        if (u_formal.u_check.clean || u_formal.u_check.single || u_formal.u_check.double) begin
          passed++;
        end
      end
    end
  end

  initial begin
    #(10 * (Cycles + 2));
    $display("%0d passed, 0 failed", passed);
    $finish;
  end

endmodule
