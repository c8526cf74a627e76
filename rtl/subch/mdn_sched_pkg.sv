package mdn_sched_pkg;
  import mdn_pkg::*;

  localparam int unsigned NUM_PAIRS = CQ_DEPTH * (CQ_DEPTH - 1) / 2;
  localparam int unsigned CQ_IDX_W = $clog2(CQ_DEPTH);
  localparam int unsigned BATCH_W = WQ_IDX_W + 1;

  // ordering key of an entry, compared before age
  typedef struct packed {
    logic              urgent;
    logic [PRIO_W-1:0] prio;
    logic              rank_pref;
  } mdn_sched_key_t;

  // flat index of the pair (low, high), low < high
  function automatic int unsigned pair_index(int unsigned low, int unsigned high);
    return low * CQ_DEPTH - (low * (low + 1)) / 2 + (high - low - 1);
  endfunction

  function automatic logic [BANK_IDX_W-1:0] bank_index(logic [RANK_W-1:0] rank, logic [BG_W-1:0] bg,
                                                       logic [BA_W-1:0] bank);
    return {rank, bg, bank};
  endfunction

  function automatic logic is_column(mdn_cmd_e cmd);
    return cmd inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA};
  endfunction

  // banks of one rank, or of one bank index across the bank groups of a rank
  function automatic logic [NUM_BANKS-1:0] rank_banks(logic [RANK_W-1:0] rank);
    logic [NUM_BANKS-1:0] banks;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      banks[b] = RANK_W'(b / BANKS_PER_RANK) == rank;
    end
    return banks;
  endfunction

  function automatic logic [NUM_BANKS-1:0] same_banks(logic [RANK_W-1:0] rank,
                                                      logic [BA_W-1:0] bank);
    logic [NUM_BANKS-1:0] banks;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      banks[b] = (RANK_W'(b / BANKS_PER_RANK) == rank) && (BA_W'(b % NUM_BA) == bank);
    end
    return banks;
  endfunction

  function automatic logic [NUM_BANKS-1:0] one_bank(logic [RANK_W-1:0] rank, logic [BG_W-1:0] bg,
                                                    logic [BA_W-1:0] bank);
    logic [NUM_BANKS-1:0] banks;
    banks = '0;
    banks[bank_index(rank, bg, bank)] = 1'b1;
    return banks;
  endfunction

  // banks that a command leaves precharged
  function automatic logic [NUM_BANKS-1:0] close_set(mdn_cmd_e cmd, logic [RANK_W-1:0] rank,
                                                     logic [BG_W-1:0] bg, logic [BA_W-1:0] bank);
    if (cmd inside {CMD_PREPB, CMD_RDA, CMD_WRA}) return one_bank(rank, bg, bank);
    if (cmd inside {CMD_PREAB, CMD_REFAB, CMD_RFMAB, CMD_SRE}) return rank_banks(rank);
    if (cmd inside {CMD_PRESB, CMD_REFSB, CMD_RFMSB}) return same_banks(rank, bank);
    return '0;
  endfunction

  // banks whose stage 1 result a command makes stale
  function automatic logic [NUM_BANKS-1:0] touch_set(mdn_cmd_e cmd, logic [RANK_W-1:0] rank,
                                                     logic [BG_W-1:0] bg, logic [BA_W-1:0] bank);
    if (cmd == CMD_NOP) return '0;
    if (cmd inside {CMD_ACT, CMD_PREPB, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA}) begin
      return one_bank(rank, bg, bank);
    end
    if (cmd inside {CMD_PRESB, CMD_REFSB, CMD_RFMSB}) return same_banks(rank, bank);
    return rank_banks(rank);
  endfunction

endpackage
