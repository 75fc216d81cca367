// Bank write queues and arrays. Check bits are added as a write enters its
// queue, and it leaves in any cycle in which none of its SRAMs is read. A
// walk write of init rows goes to all banks at once ahead of the queues. A
// pending error injection goes into the next write of its array, in the
// lowest bank that writes it.
module dhn_sf_banks #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type write_t = logic,
    localparam int unsigned NumWays = CFG.NumWays,
    localparam int unsigned NumBanks = CFG.NumBanks,
    localparam int unsigned BankW = dhn_pkg::bank_w(CFG),
    localparam int unsigned RowW = dhn_pkg::bank_row_w(CFG),
    localparam int unsigned QueueDepth = CFG.WriteQueueDepth,
    localparam int unsigned QueueCountW = $clog2(QueueDepth + 1),
    localparam int unsigned PayloadW = dhn_pkg::dir_payload_w(CFG),
    localparam int unsigned WideCodeW = PayloadW + dhn_pkg::secded_check_w(PayloadW),
    localparam int unsigned NarrowW = dhn_pkg::narrow_payload_w(CFG),
    localparam int unsigned NarrowCodeW = NarrowW + dhn_pkg::secded_check_w(NarrowW),
    localparam int unsigned RegionW = dhn_pkg::RegionIdxW
) (
    input logic clk_i,
    input logic rst_ni,
    input logic hold_i,

    // Reads of F1 and F3
    input logic [NumBanks-1:0] narrow_read_i,
    input logic [    RowW-1:0] narrow_row_i,
    input logic [ NumWays-1:0] wide_read_i  [NumBanks],
    input logic [    RowW-1:0] wide_row_i,

    // F6 writes and walk writes
    input logic                 push_i,
    input logic   [  BankW-1:0] push_bank_i,
    input write_t               push_data_i,
    input logic   [RegionW-1:0] push_region_i,
    input logic                 walk_write_i,
    input logic                 walk_init_i,
    input logic   [   RowW-1:0] walk_row_i,
    input logic   [NumWays-1:0] walk_ways_i,

    // Error injection
    input  logic inject_valid_i,
    input  logic inject_wide_i,
    input  logic inject_double_i,
    output logic inject_done_o,

    output logic [NarrowCodeW-1:0] narrow_code_o[NumBanks],
    output logic [  WideCodeW-1:0] wide_code_o  [NumBanks][   NumWays],
    output logic [ QueueDepth-1:0] slot_valid_o [NumBanks],
    output logic [       RowW-1:0] slot_row_o   [NumBanks][QueueDepth],
    output logic [QueueCountW-1:0] count_o      [NumBanks]
);

  logic inject_pending_q;
  logic inject_wide_q;
  logic inject_double_q;
  logic [NumBanks-1:0] writes_narrow;
  logic [NumBanks-1:0] writes_wide;
  logic [NumBanks-1:0] inject_narrow_here;
  logic [NumBanks-1:0] inject_wide_here;
  logic [1:0] flip_bits;

  assign flip_bits = inject_double_q ? 2'b11 : 2'b01;

  // Encode on push
  typedef struct packed {
    logic [RowW-1:0] row;
    logic narrow_we;
    logic [NarrowCodeW-1:0] narrow;
    logic [NumWays-1:0] ways;
    logic [WideCodeW-1:0] wide;
  } coded_write_t;

  coded_write_t push_coded;
  logic [NarrowCodeW-1:0] init_narrow_code;
  logic [WideCodeW-1:0] init_wide_code;

  assign push_coded.row = push_data_i.row;
  assign push_coded.narrow_we = push_data_i.narrow_we;
  assign push_coded.ways = push_data_i.ways;

  dhn_secded_enc #(
      .DataW(NarrowW)
  ) u_narrow_enc (
      .data_i(push_data_i.narrow),
      .code_o(push_coded.narrow)
  );

  // A new entry's register index comes from the region filter late in F6.
  // The word leaves its field zero and the code is linear, so we encode the
  // index alone and add it in last, a few XOR levels from the port.
  logic [WideCodeW-1:0] push_base_code;
  logic [WideCodeW-1:0] push_region_code;

  dhn_secded_enc #(
      .DataW(PayloadW)
  ) u_wide_enc (
      .data_i(push_data_i.wide),
      .code_o(push_base_code)
  );

  dhn_secded_enc #(
      .DataW(PayloadW)
  ) u_region_enc (
      .data_i({push_region_i, (PayloadW - RegionW)'(0)}),
      .code_o(push_region_code)
  );

  assign push_coded.wide = push_base_code ^ push_region_code;

  // Init rows
  dhn_secded_enc #(
      .DataW(NarrowW)
  ) u_init_narrow_enc (
      .data_i('0),
      .code_o(init_narrow_code)
  );

  dhn_secded_enc #(
      .DataW(PayloadW)
  ) u_init_wide_enc (
      .data_i('0),
      .code_o(init_wide_code)
  );

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic push;
    logic pop;
    logic head_valid;
    coded_write_t head;
    // Only the ways and the wide codeword of the next head are read
    // verilator lint_off UNUSEDSIGNAL
    coded_write_t head_next;
    // verilator lint_on UNUSEDSIGNAL
    coded_write_t slot[QueueDepth];
    logic [WideCodeW-1:0] way_data_q[NumWays];
    logic [WideCodeW-1:0] way_wdata[NumWays];
    logic narrow_busy;
    logic head_fits;
    logic [NumWays-1:0] write_ways;
    logic write_narrow;
    logic [RowW-1:0] write_row;

    assign push = push_i && push_bank_i == BankW'(b);

    dhn_sf_write_queue #(
        .T    (coded_write_t),
        .Depth(QueueDepth)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_i      (push),
        .push_data_i (push_coded),
        .pop_i       (pop),
        .head_valid_o(head_valid),
        .head_o      (head),
        .head_next_o (head_next),
        .slot_valid_o(slot_valid_o[b]),
        .slot_o      (slot),
        .count_o     (count_o[b])
    );

    for (genvar d = 0; d < QueueDepth; d++) begin : g_slot
      assign slot_row_o[b][d] = slot[d].row;
    end

    // Each way keeps its own copy of the head's wide codeword, loaded only
    // when the head writes that way. A shared register would drive the data
    // pins of every wide macro in the bank (64 at full size).
    always_ff @(posedge clk_i) begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        if (head_next.ways[w]) begin
          way_data_q[w] <= head_next.wide;
        end
      end
    end

    for (genvar w = 0; w < NumWays; w++) begin : g_way_data
      assign way_wdata[w] = walk_write_i ? init_wide_code : way_data_q[w];
    end

    // The head writes when none of its SRAMs is read this cycle
    assign narrow_busy = narrow_read_i[b] && head.narrow_we;
    assign head_fits = !narrow_busy && ((head.ways & wide_read_i[b]) == '0);
    assign pop = head_valid && !hold_i && !walk_write_i && head_fits;

    assign write_narrow = walk_write_i ? walk_init_i : pop && head.narrow_we;
    assign write_ways = walk_write_i ? walk_ways_i : (pop ? head.ways : '0);
    assign write_row = walk_write_i ? walk_row_i : head.row;
    assign writes_narrow[b] = write_narrow;
    assign writes_wide[b] = write_ways != '0;

    dhn_sf_array #(
        .CFG(CFG)
    ) u_array (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .narrow_read_i      (narrow_read_i[b]),
        .narrow_read_row_i  (narrow_row_i),
        .wide_read_i        (wide_read_i[b]),
        .wide_read_row_i    (wide_row_i),
        .write_narrow_i     (write_narrow),
        .write_ways_i       (write_ways),
        .write_row_i        (write_row),
        .write_narrow_code_i(walk_write_i ? init_narrow_code : head.narrow),
        .write_wide_code_i  (way_wdata),
        .flip_narrow_i      (inject_narrow_here[b] ? flip_bits : 2'b00),
        .flip_wide_i        (inject_wide_here[b] ? flip_bits : 2'b00),
        .narrow_code_o      (narrow_code_o[b]),
        .wide_code_o        (wide_code_o[b])
    );
  end

  // Injection target
  logic [NumBanks-1:0] narrow_below;
  logic [NumBanks-1:0] wide_below;

  always_comb begin
    narrow_below = '0;
    wide_below   = '0;
    for (int unsigned b = 1; b < NumBanks; b++) begin
      narrow_below[b] = narrow_below[b-1] | writes_narrow[b-1];
      wide_below[b]   = wide_below[b-1] | writes_wide[b-1];
    end
    inject_narrow_here = (inject_pending_q && !inject_wide_q) ? writes_narrow & ~narrow_below : '0;
    inject_wide_here   = (inject_pending_q && inject_wide_q) ? writes_wide & ~wide_below : '0;
  end

  assign inject_done_o = (inject_narrow_here | inject_wide_here) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_pending_q <= 1'b0;
      inject_wide_q <= 1'b0;
      inject_double_q <= 1'b0;
    end else if (inject_valid_i) begin
      inject_pending_q <= 1'b1;
      inject_wide_q <= inject_wide_i;
      inject_double_q <= inject_double_i;
    end else if (inject_done_o) begin
      inject_pending_q <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  for (genvar b = 0; b < NumBanks; b++) begin : g_checks
    a_push_room: assert property (push_i && push_bank_i == BankW'(b)
        |-> 32'(count_o[b]) < QueueDepth);
    a_no_access_on_hold: assert property (hold_i |-> !narrow_read_i[b] && wide_read_i[b] == '0
        && !g_bank[b].pop);
    for (genvar w = 0; w < NumWays; w++) begin : g_way_checks
      a_way_copy: assert property (g_bank[b].head_valid && g_bank[b].head.ways[w]
          |-> g_bank[b].way_data_q[w] == g_bank[b].head.wide);
    end
  end
  a_region_into_open_field: assert property (push_region_i != '0
      |-> push_i && push_data_i.wide[PayloadW-1-:RegionW] == '0);
  a_inject_one_bank: assert property ($onehot0(inject_narrow_here | inject_wide_here));
  // verilog_format: on
`endif

endmodule
