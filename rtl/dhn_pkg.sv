// Duncannon-HN shared definitions
package dhn_pkg;

  // Fixed widths
  localparam int unsigned PaW = 48;
  localparam int unsigned LineOffW = 6;
  localparam int unsigned SliceIdW = 3;
  localparam int unsigned LineW = PaW - LineOffW - SliceIdW;  // PA[47:9]
  localparam int unsigned AgentIdW = 6;
  localparam int unsigned TxnW = 8;
  localparam int unsigned HomeTxnW = 8;
  localparam int unsigned FlitW = 256;
  localparam int unsigned FlitBytes = FlitW / 8;
  localparam int unsigned LineBits = 512;
  localparam int unsigned LineBytes = LineBits / 8;
  localparam int unsigned MaxAgents = 64;
  localparam int unsigned RegionIdxW = 6;
  localparam int unsigned RegionCountW = 16;
  localparam int unsigned BufIdxW = 6;
  localparam int unsigned PocIdxW = 6;
  localparam int unsigned BiIdxW = 3;
  localparam int unsigned MaxWays = 16;
  localparam int unsigned WayIdxW = 4;
  localparam int unsigned PartialTagW = 6;
  localparam int unsigned NumPointers = 4;
  localparam int unsigned PointerW = 6;
  localparam int unsigned NumGroups = 16;
  localparam int unsigned GroupSize = 4;
  localparam int unsigned MemAxiIdW = BufIdxW;
  localparam int unsigned IoAxiIdW = 4;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // Home transaction ids: POC entries, back-invalidation entries, then the
  // CompAck table's slots
  localparam int unsigned BiTxnBase = 64;
  localparam int unsigned CompAckTxnBase = 72;
  localparam int unsigned MaxCompAckSlots = 64;

  // Configuration
  typedef struct packed {
    int unsigned NumAgents;
    bit          PointerDir;
    int unsigned NumSets;
    int unsigned NumWays;
    int unsigned NumBanks;
    int unsigned NumRegions;
    int unsigned PocEntries;
    int unsigned ReqQueueDepth;
    int unsigned CompAckSlots;
    int unsigned IoReservedEntries;
    int unsigned BiEntries;
    int unsigned BufLines;
    int unsigned AgentBufFloor;
    int unsigned IoBufMax;
    int unsigned MaxReads;
    int unsigned MaxWrites;
    int unsigned ReqLinkDepth;
    int unsigned RspLinkDepth;
    int unsigned DatLinkDepth;
    int unsigned SnpCredits;
    int unsigned RspCredits;
    int unsigned DatCredits;
    int unsigned SnpQueueDepth;
    int unsigned WriteQueueDepth;
  } dhn_cfg_t;

  localparam dhn_cfg_t DhnFullCfg = '{
      NumAgents: 16,
      PointerDir: 1'b0,
      NumSets: 4096,
      NumWays: 16,
      NumBanks: 4,
      NumRegions: 64,
      PocEntries: 64,
      ReqQueueDepth: 128,
      CompAckSlots: 64,
      IoReservedEntries: 2,
      BiEntries: 8,
      BufLines: 64,
      AgentBufFloor: 4,
      IoBufMax: 8,
      MaxReads: 48,
      MaxWrites: 16,
      ReqLinkDepth: 4,
      RspLinkDepth: 8,
      DatLinkDepth: 8,
      SnpCredits: 16,
      RspCredits: 16,
      DatCredits: 16,
      SnpQueueDepth: 8,
      WriteQueueDepth: 4
  };

  localparam dhn_cfg_t DhnPtrCfg = '{
      NumAgents: 64,
      PointerDir: 1'b1,
      NumSets: 4096,
      NumWays: 16,
      NumBanks: 4,
      NumRegions: 64,
      PocEntries: 64,
      ReqQueueDepth: 128,
      CompAckSlots: 64,
      IoReservedEntries: 2,
      BiEntries: 8,
      BufLines: 64,
      AgentBufFloor: 4,
      IoBufMax: 8,
      MaxReads: 48,
      MaxWrites: 16,
      ReqLinkDepth: 4,
      RspLinkDepth: 8,
      DatLinkDepth: 8,
      SnpCredits: 16,
      RspCredits: 16,
      DatCredits: 16,
      SnpQueueDepth: 8,
      WriteQueueDepth: 4
  };

  // Layout size: 512 sets, everything else as shipped
  localparam dhn_cfg_t DhnFullPnrCfg = '{
      NumAgents: 16,
      PointerDir: 1'b0,
      NumSets: 512,
      NumWays: 16,
      NumBanks: 4,
      NumRegions: 64,
      PocEntries: 64,
      ReqQueueDepth: 128,
      CompAckSlots: 64,
      IoReservedEntries: 2,
      BiEntries: 8,
      BufLines: 64,
      AgentBufFloor: 4,
      IoBufMax: 8,
      MaxReads: 48,
      MaxWrites: 16,
      ReqLinkDepth: 4,
      RspLinkDepth: 8,
      DatLinkDepth: 8,
      SnpCredits: 16,
      RspCredits: 16,
      DatCredits: 16,
      SnpQueueDepth: 8,
      WriteQueueDepth: 4
  };

  // Layout size for the POC, the region filter and the memory master, which
  // stay past 40,000 cells at 512 sets: fewer entries, region registers,
  // CompAck slots and buffer lines
  localparam dhn_cfg_t DhnFullPnrReducedCfg = '{
      NumAgents: 16,
      PointerDir: 1'b0,
      NumSets: 512,
      NumWays: 16,
      NumBanks: 4,
      NumRegions: 16,
      PocEntries: 8,
      ReqQueueDepth: 128,
      CompAckSlots: 8,
      IoReservedEntries: 2,
      BiEntries: 8,
      BufLines: 32,
      AgentBufFloor: 4,
      IoBufMax: 8,
      MaxReads: 24,
      MaxWrites: 8,
      ReqLinkDepth: 4,
      RspLinkDepth: 8,
      DatLinkDepth: 8,
      SnpCredits: 16,
      RspCredits: 16,
      DatCredits: 16,
      SnpQueueDepth: 8,
      WriteQueueDepth: 4
  };

  // Layout size for the filter pipeline, which stays past 40,000 cells at
  // 512 sets: half the ways
  localparam dhn_cfg_t DhnFullPnrEightWayCfg = '{
      NumAgents: 16,
      PointerDir: 1'b0,
      NumSets: 512,
      NumWays: 8,
      NumBanks: 4,
      NumRegions: 64,
      PocEntries: 64,
      ReqQueueDepth: 128,
      CompAckSlots: 64,
      IoReservedEntries: 2,
      BiEntries: 8,
      BufLines: 64,
      AgentBufFloor: 4,
      IoBufMax: 8,
      MaxReads: 48,
      MaxWrites: 16,
      ReqLinkDepth: 4,
      RspLinkDepth: 8,
      DatLinkDepth: 8,
      SnpCredits: 16,
      RspCredits: 16,
      DatCredits: 16,
      SnpQueueDepth: 8,
      WriteQueueDepth: 4
  };

  // Small sizes for unit tests and proofs: sets fill and victims appear quickly
  localparam dhn_cfg_t DhnFullSmallCfg = '{
      NumAgents: 4,
      PointerDir: 1'b0,
      NumSets: 16,
      NumWays: 4,
      NumBanks: 4,
      NumRegions: 8,
      PocEntries: 16,
      ReqQueueDepth: 4,
      CompAckSlots: 4,
      IoReservedEntries: 2,
      BiEntries: 4,
      BufLines: 16,
      AgentBufFloor: 4,
      IoBufMax: 4,
      MaxReads: 8,
      MaxWrites: 4,
      ReqLinkDepth: 2,
      RspLinkDepth: 4,
      DatLinkDepth: 4,
      SnpCredits: 4,
      RspCredits: 4,
      DatCredits: 4,
      SnpQueueDepth: 4,
      WriteQueueDepth: 2
  };

  localparam dhn_cfg_t DhnPtrSmallCfg = '{
      NumAgents: 16,
      PointerDir: 1'b1,
      NumSets: 16,
      NumWays: 4,
      NumBanks: 4,
      NumRegions: 8,
      PocEntries: 16,
      ReqQueueDepth: 4,
      CompAckSlots: 4,
      IoReservedEntries: 2,
      BiEntries: 4,
      BufLines: 16,
      AgentBufFloor: 4,
      IoBufMax: 4,
      MaxReads: 8,
      MaxWrites: 4,
      ReqLinkDepth: 2,
      RspLinkDepth: 4,
      DatLinkDepth: 4,
      SnpCredits: 4,
      RspCredits: 4,
      DatCredits: 4,
      SnpQueueDepth: 4,
      WriteQueueDepth: 2
  };

  // Derived sizes
  function automatic int unsigned clog2_min1(int unsigned value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

  function automatic int unsigned set_w(dhn_cfg_t cfg);
    return $clog2(cfg.NumSets);
  endfunction

  function automatic int unsigned tag_w(dhn_cfg_t cfg);
    return LineW - $clog2(cfg.NumSets);
  endfunction

  // Set hash. Tag bit i flips the set bits given by the top set_w bits of the
  // low word of (i + 1) * 32'h9E3779B1, so low tag bits also flip high set
  // bits and streams whose buffers sit a multiple of 2 MiB apart spread over
  // every set. The map is linear and independent of the partial-tag fold,
  // and the line comes back from tag and set by the same XOR.
  localparam int unsigned MaxSetW = 12;
  localparam logic [31:0] SetHashMultiplier = 32'h9E37_79B1;

  function automatic logic [MaxSetW-1:0] set_hash_mask(int unsigned set_bits, int unsigned tag_bit);
    logic [31:0] product;
    product = (tag_bit + 1) * SetHashMultiplier;
    return MaxSetW'(product >> (32 - set_bits));
  endfunction

  function automatic logic [MaxSetW-1:0] set_hash(dhn_cfg_t cfg, logic [LineW-1:0] line);
    logic [MaxSetW-1:0] hash;
    hash = '0;
    for (int unsigned i = 0; i < LineW - set_w(cfg); i++) begin
      if (line[set_w(cfg)+i]) hash ^= set_hash_mask(set_w(cfg), i);
    end
    return hash;
  endfunction

  // Hashed set index of a line, and the line back from its tag and set
  function automatic logic [MaxSetW-1:0] set_of(dhn_cfg_t cfg, logic [LineW-1:0] line);
    logic [MaxSetW-1:0] plain;
    plain = MaxSetW'(line & LineW'((1 << set_w(cfg)) - 1));
    return plain ^ set_hash(cfg, line);
  endfunction

  function automatic logic [LineW-1:0] line_of(dhn_cfg_t cfg, logic [LineW-1:0] tag_line,
                                                logic [MaxSetW-1:0] set);
    logic [LineW-1:0] line;
    logic [MaxSetW-1:0] plain;
    plain = set ^ set_hash(cfg, tag_line);
    line = tag_line & ~LineW'((1 << set_w(cfg)) - 1);
    return line | LineW'(plain & MaxSetW'((1 << set_w(cfg)) - 1));
  endfunction

  function automatic int unsigned bank_w(dhn_cfg_t cfg);
    return $clog2(cfg.NumBanks);
  endfunction

  function automatic int unsigned bank_row_w(dhn_cfg_t cfg);
    return $clog2(cfg.NumSets / cfg.NumBanks);
  endfunction

  function automatic int unsigned agent_w(dhn_cfg_t cfg);
    return $clog2(cfg.NumAgents);
  endfunction

  // Extended Hamming: smallest p with 2**p >= data_w + p + 1, plus overall parity
  function automatic int unsigned secded_check_w(int unsigned data_w);
    int unsigned parity;
    parity = 1;
    while ((2 ** parity) < (data_w + parity + 1)) parity++;
    return parity + 1;
  endfunction

  // Stored directory entry payload widths (before check bits)
  function automatic int unsigned dir_payload_w(dhn_cfg_t cfg);
    if (cfg.PointerDir) begin
      // tag, state, coarse flag, pointer count, four pointers or group vector, owner, register
      return tag_w(cfg) + 2 + 1 + 3 + NumPointers * PointerW + AgentIdW + RegionIdxW;
    end
    // tag, state, presence vector, owner, register
    return tag_w(cfg) + 2 + cfg.NumAgents + $clog2(cfg.NumAgents) + RegionIdxW;
  endfunction

  function automatic int unsigned narrow_payload_w(dhn_cfg_t cfg);
    return cfg.NumWays * (1 + PartialTagW);
  endfunction

  // Agent request opcodes, and the I/O line requests that only the POC sees
  typedef enum logic [3:0] {
    ReqReadShared    = 4'd0,
    ReqReadUnique    = 4'd1,
    ReqCleanUnique   = 4'd2,
    ReqMakeUnique    = 4'd3,
    ReqWriteBackFull = 4'd4,
    ReqEvict         = 4'd5,
    ReqAtomicAdd     = 4'd6,
    ReqAtomicSwap    = 4'd7,
    ReqAtomicCompare = 4'd8,
    ReqAtomicMin     = 4'd9,
    ReqAtomicMax     = 4'd10,
    ReqIoRead        = 4'd12,
    ReqIoWriteFull   = 4'd13,
    ReqIoWritePart   = 4'd14
  } req_op_e;

  typedef enum logic [2:0] {
    SnpOnce        = 3'd0,
    SnpShared      = 3'd1,
    SnpUnique      = 3'd2,
    SnpMakeInvalid = 3'd3,
    SnpSharedFwd   = 3'd4,
    SnpUniqueFwd   = 3'd5
  } snp_op_e;

  typedef enum logic [2:0] {
    RspRetryAck  = 3'd0,
    RspPCrdGrant = 3'd1,
    RspComp      = 3'd2,
    RspWbGrant   = 3'd3,
    RspCompAck   = 3'd4,
    RspSnpResp   = 3'd5
  } rsp_op_e;

  typedef enum logic [1:0] {
    DatCompData    = 2'd0,
    DatSnpRespData = 2'd1,
    DatWbData      = 2'd2,
    DatAtomicData  = 2'd3
  } dat_op_e;

  // Cache line state as granted or as reported after a snoop
  typedef enum logic [2:0] {
    StI  = 3'd0,
    StSC = 3'd1,
    StUC = 3'd2,
    StUD = 3'd3,
    StSD = 3'd4
  } line_state_e;

  // Directory entry state
  typedef enum logic [1:0] {
    DirI = 2'd0,
    DirS = 2'd1,
    DirU = 2'd2,
    DirO = 2'd3
  } dir_state_e;

  typedef enum logic [1:0] {
    RespOkay   = 2'd0,
    RespExOkay = 2'd1,
    RespSlvErr = 2'd2,
    RespDecErr = 2'd3
  } resp_err_e;

  // Link flits
  typedef struct packed {
    logic [AgentIdW-1:0] src;
    logic [TxnW-1:0]     txn;
    req_op_e             op;
    logic [PaW-1:0]      addr;
    logic                allow_retry;
    logic                atomic_wide;
    logic                atomic_signed;
    logic [63:0]         operand;
    logic [63:0]         compare;
  } req_flit_t;

  typedef struct packed {
    logic [AgentIdW-1:0] tgt;
    logic [HomeTxnW-1:0] home_txn;
    snp_op_e             op;
    logic [PaW-1:0]      addr;
    logic [AgentIdW-1:0] fwd_tgt;
    logic [TxnW-1:0]     fwd_txn;
  } snp_flit_t;

  // node is the target when the slice sends and the source when it receives
  typedef struct packed {
    logic [AgentIdW-1:0] node;
    rsp_op_e             op;
    logic [TxnW-1:0]     txn;
    logic [HomeTxnW-1:0] home_txn;
    line_state_e         state;
    logic                fwded;
    resp_err_e           err;
  } rsp_flit_t;

  typedef struct packed {
    logic [AgentIdW-1:0] node;
    dat_op_e             op;
    logic [TxnW-1:0]     txn;
    logic [HomeTxnW-1:0] home_txn;
    logic                beat;
    line_state_e         state;
    logic                pass_dirty;
    resp_err_e           err;
    logic [FlitW-1:0]    data;
  } dat_flit_t;

  // AXI4 memory master, 256-bit data, ids are buffer line indices
  typedef struct packed {
    logic [MemAxiIdW-1:0] id;
    logic [PaW-1:0]       addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic                 lock;
    logic [3:0]           cache;
    logic [2:0]           prot;
    logic [3:0]           qos;
  } mem_ax_t;

  typedef struct packed {
    logic [FlitW-1:0]     data;
    logic [FlitBytes-1:0] strb;
    logic                 last;
  } mem_w_t;

  typedef struct packed {
    logic [MemAxiIdW-1:0] id;
    resp_err_e            resp;
  } mem_b_t;

  typedef struct packed {
    logic [MemAxiIdW-1:0] id;
    logic [FlitW-1:0]     data;
    resp_err_e            resp;
    logic                 last;
  } mem_r_t;

  typedef struct packed {
    mem_ax_t aw;
    logic    aw_valid;
    mem_w_t  w;
    logic    w_valid;
    logic    b_ready;
    mem_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } mem_axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    mem_b_t b;
    logic   b_valid;
    logic   ar_ready;
    mem_r_t r;
    logic   r_valid;
  } mem_axi_rsp_t;

  // AXI4 I/O-coherent slave ports
  typedef struct packed {
    logic [IoAxiIdW-1:0] id;
    logic [PaW-1:0]      addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic                lock;
    logic [3:0]          cache;
    logic [2:0]          prot;
    logic [3:0]          qos;
  } io_ax_t;

  typedef struct packed {
    logic [FlitW-1:0]     data;
    logic [FlitBytes-1:0] strb;
    logic                 last;
  } io_w_t;

  typedef struct packed {
    logic [IoAxiIdW-1:0] id;
    resp_err_e           resp;
  } io_b_t;

  typedef struct packed {
    logic [IoAxiIdW-1:0] id;
    logic [FlitW-1:0]    data;
    resp_err_e           resp;
    logic                last;
  } io_r_t;

  typedef struct packed {
    io_ax_t aw;
    logic   aw_valid;
    io_w_t  w;
    logic   w_valid;
    logic   b_ready;
    io_ax_t ar;
    logic   ar_valid;
    logic   r_ready;
  } io_axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    io_b_t  b;
    logic   b_valid;
    logic   ar_ready;
    io_r_t  r;
    logic   r_valid;
  } io_axi_rsp_t;

  // APB4
  typedef struct packed {
    logic [ApbAddrW-1:0] addr;
    logic                sel;
    logic                enable;
    logic                write;
    logic [ApbDataW-1:0] wdata;
    logic [3:0]          strb;
    logic [2:0]          prot;
  } apb_req_t;

  typedef struct packed {
    logic [ApbDataW-1:0] rdata;
    logic                ready;
    logic                slverr;
  } apb_rsp_t;

  // Decoded directory entry, the same for both builds. Full-map uses the low
  // NumAgents holder bits. A coarse Pointer entry sets all four bits of each
  // present group.
  typedef struct packed {
    logic [LineW-1:0]      line;
    dir_state_e            state;
    logic [MaxAgents-1:0]  holders;
    logic                  coarse;
    logic                  owner_valid;
    logic [AgentIdW-1:0]   owner;
    logic [RegionIdxW-1:0] region;
  } dir_info_t;

  // Region filter choice for a new entry, made in F4 and committed in F5
  typedef enum logic [1:0] {
    RegCovered = 2'd0,
    RegFree    = 2'd1,
    RegWiden   = 2'd2,
    RegNone    = 2'd3
  } region_kind_e;

  typedef struct packed {
    region_kind_e          kind;
    logic [RegionIdxW-1:0] index;
  } region_choice_t;

  // Snoop job, from a POC entry or a BI entry
  typedef struct packed {
    logic [HomeTxnW-1:0]  home_txn;
    logic [LineW-1:0]     line;
    snp_op_e              op;
    logic [MaxAgents-1:0] targets;
    logic [AgentIdW-1:0]  fwd_tgt;
    logic [TxnW-1:0]      fwd_txn;
    logic                 buf_valid;
    logic [BufIdxW-1:0]   buf_line;
  } snoop_job_t;

  // All responses of a job are in. holders_after lists the agents that kept
  // the line, owner_after the one that kept it dirty.
  typedef struct packed {
    logic [HomeTxnW-1:0]  home_txn;
    logic                 data_valid;
    logic                 data_dirty;
    logic                 fwded;
    logic [MaxAgents-1:0] holders_after;
    logic                 owner_after_valid;
    logic [AgentIdW-1:0]  owner_after;
  } snoop_done_t;

  // Memory job: a whole-line read into a buffer line, or a write from one
  // A handed-off read also carries its CompData: requester, transaction and
  // granted state, with the CompAck slot as home_txn
  typedef struct packed {
    logic [HomeTxnW-1:0]  home_txn;
    logic                 write;
    logic [LineW-1:0]     line;
    logic [BufIdxW-1:0]   buf_line;
    logic [LineBytes-1:0] strb;
    logic                 handoff;
    logic [AgentIdW-1:0]  tgt;
    logic [TxnW-1:0]      txn;
    line_state_e          state;
  } mem_job_t;

  typedef struct packed {
    logic [HomeTxnW-1:0] home_txn;
    logic                write;
    resp_err_e           err;
  } mem_done_t;

  // Response to an agent carrying data from a buffer line
  typedef struct packed {
    logic [AgentIdW-1:0] tgt;
    dat_op_e             op;
    logic [TxnW-1:0]     txn;
    logic [HomeTxnW-1:0] home_txn;
    line_state_e         state;
    resp_err_e           err;
    logic [BufIdxW-1:0]  buf_line;
    logic                single_flit;
    logic                free_after;
  } dat_job_t;

  // Far-atomic operands, stored per POC entry at allocation
  typedef struct packed {
    logic [63:0]         operand;
    logic [63:0]         compare;
    logic                wide;
    logic                signed_compare;
    logic [LineOffW-1:0] offset;
  } atomic_operand_t;

  // ALU job: the entry's buffered line, its requester and its operands. write
  // is clear when the memory read failed, so the line is left as read.
  typedef struct packed {
    logic [HomeTxnW-1:0] home_txn;
    logic [AgentIdW-1:0] tgt;
    logic [TxnW-1:0]     txn;
    req_op_e             op;
    resp_err_e           err;
    logic                write;
    logic [BufIdxW-1:0]  buf_line;
    atomic_operand_t     operand;
  } alu_job_t;

  // Operation issued into the snoop-filter pipeline at F0
  typedef enum logic [1:0] {
    PassLookup  = 2'd0,
    PassRewrite = 2'd1,
    PassWbCheck = 2'd2
  } pipe_pass_e;

  typedef struct packed {
    logic [PocIdxW-1:0]   poc_idx;
    req_op_e              op;
    pipe_pass_e           pass;
    logic                 first_pass;   // first pass since allocation
    logic [LineW-1:0]     line;
    logic [MaxSetW-1:0]   set;          // set_of(line), kept from allocation
    logic [AgentIdW-1:0]  requester;
    logic [TxnW-1:0]      txn;
    logic                 direct;       // F5 may send the memory read itself
    logic                 region_hit;
    logic                 region_late;  // region_hit is ORed with the filter's lookup at F0
    logic [MaxAgents-1:0] holders;
    logic                 owner_valid;
    logic [AgentIdW-1:0]  owner;
  } pipe_op_t;

  // F5 outcome for a POC entry
  typedef enum logic [1:0] {
    OutProceed = 2'd0,
    OutReplay  = 2'd1,
    OutSleepBi = 2'd2,
    OutWait    = 2'd3
  } pipe_outcome_e;

  typedef enum logic [2:0] {
    GrantNone      = 3'd0,
    GrantCompData  = 3'd1,
    GrantComp      = 3'd2,
    GrantWbGrant   = 3'd3,
    GrantAtomic    = 3'd4,
    GrantIo        = 3'd5
  } grant_kind_e;

  typedef struct packed {
    logic [PocIdxW-1:0]   poc_idx;
    pipe_outcome_e        outcome;
    logic [BiIdxW-1:0]    bi_idx;
    logic                 snoop_valid;
    snp_op_e              snoop_op;
    logic [MaxAgents-1:0] snoop_targets;
    logic                 broadcast;
    logic                 mem_read;
    logic                 mem_write;
    grant_kind_e          grant;
    line_state_e          grant_state;
    logic                 dir_hit;
    logic                 entry_freed;
    logic [WayIdxW-1:0]   way;
  } pipe_result_t;

  // Victim moved into the back-invalidation tracker at F5
  typedef struct packed {
    dir_info_t          entry;
    logic [WayIdxW-1:0] way;
  } bi_alloc_t;

  // Walks issued by power and maintenance
  typedef enum logic [1:0] {
    WalkInit  = 2'd0,
    WalkFlush = 2'd1,
    WalkDrain = 2'd2,
    WalkWayInit = 2'd3
  } walk_kind_e;

  typedef struct packed {
    walk_kind_e         kind;
    logic [15:0]        row;
    logic [MaxWays-1:0] ways;
  } walk_req_t;

  // I/O port line requests. Each port tracks at most MaxIoSlots bursts, and a
  // line request names its slot so that completions find their way back.
  localparam int unsigned NumIoPorts = 2;
  localparam int unsigned MaxIoSlots = 8;
  localparam int unsigned IoSlotW = 3;

  typedef struct packed {
    req_op_e            op;
    logic [LineW-1:0]   line;
    logic [IoSlotW-1:0] slot;
    logic [BufIdxW-1:0] buf_line;
  } io_line_req_t;

  typedef struct packed {
    logic [IoSlotW-1:0] slot;
    resp_err_e          err;
  } io_line_done_t;

  // ECC event from either array
  typedef struct packed {
    logic               valid;
    logic               uncorrectable;
    logic               wide;
    logic [15:0]        set;
    logic [WayIdxW-1:0] way;
  } ecc_event_t;

  // Request classes for the event counters
  typedef enum logic [3:0] {
    ClassReadShared  = 4'd0,
    ClassReadUnique  = 4'd1,
    ClassCleanUnique = 4'd2,
    ClassMakeUnique  = 4'd3,
    ClassWriteBack   = 4'd4,
    ClassEvict       = 4'd5,
    ClassAtomic      = 4'd6,
    ClassIoRead      = 4'd7,
    ClassIoWrite     = 4'd8
  } req_class_e;

  localparam int unsigned NumReqClasses = 9;

  function automatic req_class_e req_class(req_op_e op);
    case (op)
      ReqReadShared:    return ClassReadShared;
      ReqReadUnique:    return ClassReadUnique;
      ReqCleanUnique:   return ClassCleanUnique;
      ReqMakeUnique:    return ClassMakeUnique;
      ReqWriteBackFull: return ClassWriteBack;
      ReqEvict:         return ClassEvict;
      ReqIoRead:        return ClassIoRead;
      ReqIoWriteFull:   return ClassIoWrite;
      ReqIoWritePart:   return ClassIoWrite;
      default:          return ClassAtomic;
    endcase
  endfunction

  function automatic logic is_atomic(req_op_e op);
    return op inside {ReqAtomicAdd, ReqAtomicSwap, ReqAtomicCompare, ReqAtomicMin, ReqAtomicMax};
  endfunction

  // Requests that may create a directory entry
  function automatic logic allocates(req_op_e op);
    return op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique, ReqMakeUnique};
  endfunction

  // Per-cycle events reported by the pipeline at F5, one operation a cycle
  typedef struct packed {
    logic                    valid;
    req_class_e              req_class;
    logic                    first_pass;
    logic                    narrow_read;
    logic [WayIdxW:0]        wide_ways_read;
    logic                    victim;
  } pipe_event_t;

endpackage
