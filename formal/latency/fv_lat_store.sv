// =============================================================================
// fv_lat_store.sv : descriptor store passage of every block
// =============================================================================

module fv_lat_store
  import pz_pkg::*;
  import fv_lat_store_pkg::*;
#(
    parameter int N_MAX  = 32,
    parameter int STAGES = HI_LINK,
    parameter int DEPTH  = 16,
    parameter bit ABORTS = 1'b1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               blk_start,
    input logic               blk_done,
    input logic               blk_abort,
    input logic               start_row_t_m1,
    input logic               start_col_t_m1,
    input logic [SHORT_W-1:0] start_row_short,
    input logic [SHORT_W-1:0] start_col_short,
    input logic [        3:0] start_tag,
    input logic [        3:0] start_due,
    input logic               watch_pick
);

  localparam int L_ENG = eng_lat(N_MAX);
  localparam int L_TP = tp_lat(N_MAX);
  localparam int STAGE_STEP = L_ENG + L_TP;
  localparam int OUT_OFFSET = in_lat(N_MAX) + (STAGES - 1) * STAGE_STEP + L_ENG;
  localparam int T_BLOCK = t_max(N_MAX);
  localparam int AGE_W = $clog2(T_BLOCK + 1);
  localparam int LIFE_W = $clog2(OUT_OFFSET + 2);
  localparam logic [LIFE_W-1:0] LIFE_END = '1;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam int READERS = STAGES;
  localparam int OUT_READER = READERS - 1;
  localparam int WAIT_MAX = READERS;
  localparam int SINCE_W = 6;
  localparam int STORED_AGE = T_BLOCK + 1;
  localparam int OUT_FIRE = OUT_OFFSET - 1;

  function automatic int stage_offset(int stage);
    return in_lat(N_MAX) + (stage - 1) * STAGE_STEP;
  endfunction

  // reader r fills the holder of stage r + 2, the last one the output holder
  function automatic int fire_age(int reader);
    return reader == STAGES - 1 ? OUT_FIRE : stage_offset(reader + 2) - 1;
  endfunction

  // ===========================================================================
  // Time base and block events
  // ===========================================================================

  logic [TIME_W-1:0] now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // The formatter numbers blocks in order and closes the open block with
  // blk_done on its T-th beat or with blk_abort in any earlier cycle. A new
  // block starts after the done cycle, or with the abort of a start-of-block
  // inside a block.
  logic             open;
  logic [SEQ_W-1:0] open_seq;
  logic [SEQ_W-1:0] next_seq;
  logic [AGE_W-1:0] open_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open     <= 1'b0;
      open_seq <= '0;
      next_seq <= '0;
      open_age <= '0;
    end else begin
      if (blk_start) begin
        open     <= 1'b1;
        open_seq <= next_seq;
        next_seq <= next_seq + 1'b1;
        open_age <= '0;
      end else begin
        if (blk_done || blk_abort) begin
          open <= 1'b0;
        end
        if (open) begin
          open_age <= open_age + 1'b1;
        end
      end
    end
  end

  // information bits of a line, the bound of a commit's shortening
  logic [SHORT_W-1:0] row_info;
  logic [SHORT_W-1:0] col_info;

  assign row_info = SHORT_W'(code_k(CODE_32, start_row_t_m1));
  assign col_info = SHORT_W'(code_k(CODE_32, start_col_t_m1));

  logic input_ok;

  assign input_ok = (!blk_start || !open || blk_abort)
      && (!blk_done || (open && !blk_abort && open_age == AGE_W'(T_BLOCK - 2)))
      && (!open || blk_done || blk_abort || open_age != AGE_W'(T_BLOCK - 2))
      && (!blk_abort || open)
      && (!blk_start || !blk_done)
      && start_row_short < row_info && start_col_short < col_info;

  // ===========================================================================
  // Descriptor contents
  // ===========================================================================

  // Codes, shortenings, a tag and a due cycle are carried. The other fields
  // ride in the same entry and are held at zero to keep the model small.
  blk_cfg_t              snapshot;
  logic     [ TAG_W-1:0] tag;
  logic     [TIME_W-1:0] due;

  always_comb begin
    snapshot               = '0;
    snapshot.row.t_m1      = start_row_t_m1;
    snapshot.row.code      = CODE_32;
    snapshot.row.short_len = start_row_short;
    snapshot.col.t_m1      = start_col_t_m1;
    snapshot.col.code      = CODE_32;
    snapshot.col.short_len = start_col_short;
  end

  assign tag = TAG_W'(start_tag);
  assign due = now + TIME_W'(start_due);

  // ===========================================================================
  // Combining store
  // ===========================================================================

  // The combining store hands E1 the formatter's abort L_COMB cycles late,
  // which its own proof (lat_comb) shows.
  localparam int L_COMB = comb_lat(N_MAX);

  logic [L_COMB-1:0]            comb_abort;
  logic [L_COMB-1:0][SEQ_W-1:0] comb_abort_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_abort     <= '0;
      comb_abort_seq <= '0;
    end else begin
      comb_abort     <= {comb_abort[L_COMB-2:0], blk_abort};
      comb_abort_seq <= {comb_abort_seq[L_COMB-2:0], open_seq};
    end
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic       [ STAGES-1:0]             go;
  logic       [ STAGES-1:0]             next_valid;
  logic       [ STAGES-1:0][TIME_W-1:0] next_time;
  stage_blk_t [ STAGES-1:0]             next_blk;
  logic                                 out_go;
  logic                                 out_next_valid;
  logic       [ TIME_W-1:0]             out_next_time;
  entry_t                               out_next;
  logic                                 open_valid;
  entry_t                               open_entry;
  logic                                 store_write;
  logic       [   ADDR_W:0]             wr_ptr;
  logic       [READERS-1:0][  ADDR_W:0] rd_ptr;
  logic       [READERS-1:0]             rd_load;
  entry_t                               rd_entry;
  entry_t     [  DEPTH-1:0]             store;

  // elaborated at N_MAX, STAGES and DEPTH by the proof script
  fv_lat_store_probe u_probe (
      .clk           (clk),
      .rst_n         (rst_n),
      .now           (now),
      .blk_start     (blk_start),
      .blk_start_seq (next_seq),
      .blk_start_tag (tag),
      .blk_start_cfg (snapshot),
      .blk_start_due (due),
      .blk_done      (blk_done),
      .blk_done_seq  (open_seq),
      .blk_abort     (blk_abort),
      .blk_abort_seq (open_seq),
      .e1_abort      (comb_abort[L_COMB-1]),
      .e1_abort_seq  (comb_abort_seq[L_COMB-1]),
      .go            (go),
      .next_valid    (next_valid),
      .next_time     (next_time),
      .next_blk      (next_blk),
      .out_go        (out_go),
      .out_next_valid(out_next_valid),
      .out_next_time (out_next_time),
      .out_next      (out_next),
      .open_valid    (open_valid),
      .open_entry    (open_entry),
      .store_write   (store_write),
      .wr_ptr        (wr_ptr),
      .rd_ptr        (rd_ptr),
      .rd_load       (rd_load),
      .rd_entry      (rd_entry),
      .store         (store)
  );

  // ===========================================================================
  // Readers and holders
  // ===========================================================================

  function automatic logic [TIME_W-1:0] age_of(logic [TIME_W-1:0] start);
    return now - start;
  endfunction

  function automatic logic [LEVEL_W-1:0] level(logic [ADDR_W:0] head, logic [ADDR_W:0] tail);
    logic [LEVEL_W:0] difference;
    difference = (LEVEL_W + 1)'(head[ADDR_W-1:0]) - (LEVEL_W + 1)'(tail[ADDR_W-1:0]);
    if (head[ADDR_W] != tail[ADDR_W]) begin
      difference += (LEVEL_W + 1)'(DEPTH);
    end
    return LEVEL_W'(difference);
  endfunction

  function automatic int level_full(logic [ADDR_W:0] head, logic [ADDR_W:0] tail);
    return int'(head[ADDR_W-1:0]) - int'(tail[ADDR_W-1:0])
        + (head[ADDR_W] != tail[ADDR_W] ? DEPTH : 0);
  endfunction

  // entries that reader r has still to take, counted from its pointer
  function automatic logic [LEVEL_W-1:0] offset(int index, logic [ADDR_W:0] tail);
    return index >= int'(tail[ADDR_W-1:0]) ? LEVEL_W'(index - int'(tail[ADDR_W-1:0]))
        : LEVEL_W'(index + DEPTH - int'(tail[ADDR_W-1:0]));
  endfunction

  // Reader r fills holder r, which is the stage holder of stage r + 2, or
  // the output holder for the last reader.
  logic [READERS-1:0]              held;
  logic [READERS-1:0][ TIME_W-1:0] held_start;
  logic [READERS-1:0][ TIME_W-1:0] held_time;
  logic [READERS-1:0]              fire;
  logic [READERS-1:0]              request;
  logic [READERS-1:0][LEVEL_W-1:0] unread;
  logic [READERS-1:0][ TIME_W-1:0] first_age;
  logic [LEVEL_W-1:0]              used;

  assign used = level(wr_ptr, rd_ptr[OUT_READER]);

  for (genvar r = 0; r < READERS; r++) begin : g_holder
    if (r == OUT_READER) begin : g_out
      assign held[r]       = out_next_valid;
      assign held_start[r] = out_next.desc.start;
      assign held_time[r]  = out_next_time;
      assign fire[r]       = out_go;
    end else begin : g_stage
      assign held[r]       = next_valid[r+1];
      assign held_start[r] = next_blk[r+1].start;
      assign held_time[r]  = next_time[r+1];
      assign fire[r]       = go[r+1];
    end
    assign request[r]   = !held[r] && !rd_load[r] && rd_ptr[r] != wr_ptr;
    assign unread[r]    = level(wr_ptr, rd_ptr[r]);
    assign first_age[r] = age_of(store[rd_ptr[r][ADDR_W-1:0]].desc.start);
  end

  // Each reader's wait for the port, and the cycles since its last load and
  // since the last store write, which bound that wait.
  logic [READERS-1:0][SINCE_W-1:0] wait_count;
  logic [READERS-1:0][SINCE_W-1:0] since_load_q;
  logic [READERS-1:0][SINCE_W-1:0] since_load;
  logic [ LIFE_W-1:0]              last_write_age;
  logic                            write_long;
  logic [ LIFE_W-1:0]              write_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count     <= '0;
      since_load_q   <= '1;
      last_write_age <= '1;
    end else begin
      for (int r = 0; r < READERS; r++) begin
        wait_count[r] <= request[r] ? wait_count[r] + 1'b1 : '0;
        if (rd_load[r]) begin
          since_load_q[r] <= SINCE_W'(1);
        end else if (since_load_q[r] != '1) begin
          since_load_q[r] <= since_load_q[r] + 1'b1;
        end
      end
      if (store_write) begin
        last_write_age <= LIFE_W'(STORED_AGE);
      end else if (last_write_age != '1) begin
        last_write_age <= last_write_age + 1'b1;
      end
    end
  end

  for (genvar r = 0; r < READERS; r++) begin : g_since
    assign since_load[r] = rd_load[r] ? '0 : since_load_q[r];
  end

  // cycles since the last store write
  assign write_long = last_write_age == '1;
  assign write_gap  = last_write_age - LIFE_W'(T_BLOCK);

  // ===========================================================================
  // Watched block
  // ===========================================================================

  // One block, picked freely at its start, is followed to the output holder.
  // Since the pick is free, what holds for it holds for every block. A block
  // is known by its start cycle, which no other block in flight shares, and
  // the watch ends once the block is older than any holder's offset.
  logic                 watch_armed;
  logic                 watch_open;
  logic                 watch_done;
  logic                 watch_abort;
  logic   [ LIFE_W-1:0] watch_age;
  entry_t               watch_entry;
  logic   [ ADDR_W-1:0] watch_index;
  logic   [READERS-1:0] watch_loaded;
  logic                 watch_live;
  logic                 watch_stored;

  assign watch_live   = watch_armed && watch_age != LIFE_END;
  assign watch_stored = watch_live && watch_done && watch_age >= LIFE_W'(STORED_AGE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_armed  <= 1'b0;
      watch_open   <= 1'b0;
      watch_done   <= 1'b0;
      watch_abort  <= 1'b0;
      watch_age    <= '0;
      watch_loaded <= '0;
    end else begin
      if (blk_start && watch_pick && !watch_armed) begin
        watch_armed  <= 1'b1;
        watch_open   <= 1'b1;
        watch_done   <= 1'b0;
        watch_abort  <= 1'b0;
        watch_age    <= LIFE_W'(1);
        watch_loaded <= '0;
      end else begin
        if (watch_open && blk_done) begin
          watch_open <= 1'b0;
          watch_done <= 1'b1;
        end
        if (watch_open && blk_abort) begin
          watch_open  <= 1'b0;
          watch_abort <= 1'b1;
        end
        if (watch_live) begin
          watch_age <= watch_age + 1'b1;
        end
        for (int r = 0; r < READERS; r++) begin
          if (rd_load[r] && rd_entry.desc.start == watch_entry.desc.start && watch_live) begin
            watch_loaded[r] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (blk_start && watch_pick && !watch_armed) begin
      watch_entry            <= '0;
      watch_entry.desc.seq   <= next_seq;
      watch_entry.desc.start <= now;
      watch_entry.desc.cfg   <= snapshot;
      watch_entry.desc.tag   <= tag;
      watch_entry.due        <= due;
    end
    if (store_write && watch_live && open_entry.desc.start == watch_entry.desc.start) begin
      watch_index <= wr_ptr[ADDR_W-1:0];
    end
  end

  // ===========================================================================
  // Holders and loads against the watched block
  // ===========================================================================

  // A complete block must be in each holder, with its own fields, when that
  // holder fires at the block's offset, and no holder may fire it at any
  // other time or at all if it was aborted. A reader loads it once, before
  // the offset.
  logic [READERS-1:0] fire_hit;
  logic [READERS-1:0] fields_ok;
  logic [READERS-1:0] fire_ok;
  logic [READERS-1:0] only_ok;
  logic [READERS-1:0] load_hit;
  logic [READERS-1:0] load_ok;

  for (genvar r = 0; r < READERS; r++) begin : g_reader
    localparam int FIRE = fire_age(r);

    if (r == OUT_READER) begin : g_out
      assign fields_ok[r] = out_next == watch_entry;
    end else begin : g_stage
      code_cfg_t own;

      assign own = r % 2 == 0 ? watch_entry.desc.cfg.col : watch_entry.desc.cfg.row;
      assign fields_ok[r] = next_blk[r+1].seq == watch_entry.desc.seq && next_blk[r+1].code == own;
    end

    assign fire_hit[r] = fire[r] && held_start[r] == watch_entry.desc.start && watch_live;
    assign fire_ok[r] = !(watch_live && watch_done && watch_age == LIFE_W'(FIRE))
        || (fire_hit[r] && fields_ok[r]);
    assign only_ok[r] = !fire_hit[r] || (watch_done && watch_age == LIFE_W'(FIRE));

    assign load_hit[r] = rd_load[r] && rd_entry.desc.start == watch_entry.desc.start && watch_live;
    assign load_ok[r] = !load_hit[r]
        || (watch_done && !watch_loaded[r] && watch_age < LIFE_W'(FIRE) && rd_entry == watch_entry);
  end

  // a second block leaves through the output holder after a first one
  logic out_fired;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_fired <= 1'b0;
    end else if (out_go) begin
      out_fired <= 1'b1;
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // Open block. The open entry holds the block whose input is open, and the
  // store is written with it in the cycle after its last beat, 32 cycles
  // after its start.
  logic inv_open;
  logic inv_write;

  assign inv_open = !open
      || (open_valid && open_entry.desc.start == now - TIME_W'(open_age) - 1'b1
          && open_entry.desc.seq == open_seq && open_age <= AGE_W'(T_BLOCK - 2)
          && (write_long || write_gap > LIFE_W'(open_age)));

  logic [TIME_W-1:0] open_entry_age;

  assign open_entry_age = age_of(open_entry.desc.start);

  assign inv_write = last_write_age >= LIFE_W'(STORED_AGE)
      && (!store_write || (!open && open_entry_age == TIME_W'(T_BLOCK)
                           && (write_long || write_gap >= LIFE_W'(T_BLOCK))));

  // Store. Entries from the output reader's pointer up are complete blocks
  // in start order, at least a block time apart, the newest being the last
  // written. Each reader is at or past the one after it.
  logic [DEPTH-1:0]             inv_entry;
  logic [DEPTH-1:0][TIME_W-1:0] entry_age;
  logic                         inv_newest;
  logic                         inv_used;

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    localparam int NEXT = (i + 1) % DEPTH;
    logic [LEVEL_W-1:0] position;

    assign position = offset(i, rd_ptr[OUT_READER]);
    assign entry_age[i] = age_of(store[i].desc.start);

    assign inv_entry[i] = position >= used
        || (entry_age[i] > TIME_W'(T_BLOCK) && entry_age[i] <= TIME_W'(OUT_FIRE)
            && (position + 1'b1 == used || entry_age[NEXT] + TIME_W'(T_BLOCK) <= entry_age[i])
            && (!watch_live || store[i].desc.start != watch_entry.desc.start
                || (watch_stored && watch_index == ADDR_W'(i))));
  end

  logic [ADDR_W-1:0] newest;

  assign newest = wr_ptr[ADDR_W-1:0] == '0 ? ADDR_W'(DEPTH - 1) : wr_ptr[ADDR_W-1:0] - 1'b1;
  assign inv_newest = used == '0 || (!write_long && entry_age[newest] == TIME_W'(last_write_age));

  always_comb begin
    inv_used = used < LEVEL_W'(DEPTH) && 32'(wr_ptr[ADDR_W-1:0]) < DEPTH;
    for (int r = 0; r < READERS; r++) begin
      inv_used &= 32'(rd_ptr[r][ADDR_W-1:0]) < DEPTH;
      inv_used &= level_full(wr_ptr, rd_ptr[r]) >= 0 && level_full(wr_ptr, rd_ptr[r]) < DEPTH;
    end
  end

  // Readers. A holder fires its block at the block's offset and holds it no
  // longer. The first entry a reader has still to take is a block time
  // younger than the one it holds or loads. A request waits at most one
  // cycle for each other reader and one for the write, so counting the
  // loads and the write seen while it waits bounds the wait. It starts at
  // least REQUEST_LEAD cycles before its entry's offset.
  localparam int REQUEST_LEAD = T_BLOCK - 1;

  logic [READERS-1:0] inv_reader;

  for (genvar r = 0; r < READERS; r++) begin : g_inv_reader
    localparam int FIRE = fire_age(r);
    localparam int LATER = r == OUT_READER ? r : r + 1;
    logic [ TIME_W-1:0] held_age;
    logic [ TIME_W-1:0] load_age;
    logic [SINCE_W-1:0] served;
    logic               holding;
    logic               loading;
    logic               waiting;
    logic               resting;

    assign held_age = age_of(held_start[r]);
    assign load_age = age_of(rd_entry.desc.start);

    always_comb begin
      served = '0;
      for (int j = 0; j < READERS; j++) begin
        if (j != r && since_load[j] < wait_count[r]) begin
          served = served + 1'b1;
        end
      end
      if (!write_long && write_gap <= LIFE_W'(wait_count[r])) begin
        served = served + 1'b1;
      end
    end

    assign holding = !held[r]
        || (held_time[r] == held_start[r] + TIME_W'(FIRE)
            && held_age > TIME_W'(T_BLOCK) && held_age <= TIME_W'(FIRE)
            && !rd_load[r] && !write_long
            && (held_age == TIME_W'(last_write_age)
                || held_age >= TIME_W'(last_write_age) + TIME_W'(T_BLOCK))
            && (since_load[r] == '1
                || held_age <= TIME_W'(FIRE - REQUEST_LEAD + WAIT_MAX + 1 + since_load[r]))
            && (unread[r] == '0 || first_age[r] + TIME_W'(T_BLOCK) <= held_age)
            && (!watch_live || held_start[r] != watch_entry.desc.start
                || (watch_done && watch_loaded[r])));

    assign loading = !rd_load[r]
        || (load_age > TIME_W'(T_BLOCK)
            && load_age <= TIME_W'(FIRE - REQUEST_LEAD + WAIT_MAX + 1) && !write_long
            && (load_age == TIME_W'(last_write_age)
                || load_age >= TIME_W'(last_write_age) + TIME_W'(T_BLOCK))
            && (unread[r] == '0 || first_age[r] + TIME_W'(T_BLOCK) <= load_age)
            && (!watch_live || rd_entry.desc.start != watch_entry.desc.start
                || (watch_stored && !watch_loaded[r])));

    assign waiting = !request[r]
        || (wait_count[r] <= SINCE_W'(WAIT_MAX)
            && first_age[r] <= TIME_W'(FIRE - REQUEST_LEAD + wait_count[r])
            && served >= wait_count[r]);

    assign resting = held[r] || rd_load[r]
        || ((request[r] || wait_count[r] == '0)
            && (since_load[r] == '1
                || since_load[r] >= SINCE_W'(REQUEST_LEAD - WAIT_MAX) + wait_count[r]));

    assign inv_reader[r] = unread[r] <= unread[LATER] && holding && loading && waiting && resting;
  end

  // Of the entries a reader has passed, the newest is the block it holds or
  // loads, unless that has fired, and every older one has fired.
  logic [READERS-1:0][DEPTH-1:0] inv_passed;

  for (genvar r = 0; r < READERS; r++) begin : g_passed_reader
    localparam int FIRE = fire_age(r);
    logic [TIME_W-1:0] current;
    logic              busy;

    assign busy    = held[r] || rd_load[r];
    assign current = held[r] ? held_start[r] : rd_entry.desc.start;

    for (genvar i = 0; i < DEPTH; i++) begin : g_passed_entry
      logic [LEVEL_W-1:0] position;
      logic [LEVEL_W-1:0] passed;

      assign position = offset(i, rd_ptr[OUT_READER]);
      assign passed = used - unread[r];

      assign inv_passed[r][i] = position >= passed || entry_age[i] > TIME_W'(FIRE)
          || (position + 1'b1 == passed && busy && store[i].desc.start == current);
    end
  end

  // A later reader has not passed the block that an earlier reader holds or
  // loads: that block is its own current one, or an entry still to take.
  logic [READERS-1:0][READERS-1:0] inv_cross;

  for (genvar j = 0; j < READERS; j++) begin : g_cross_early
    for (genvar r = 0; r < READERS; r++) begin : g_cross_late
      if (j < r) begin : g_pair
        logic [TIME_W-1:0] start;
        logic              busy;
        logic              current;
        logic              ahead;

        assign busy = held[j] || rd_load[j];
        assign start = held[j] ? held_start[j] : rd_entry.desc.start;
        assign current = (held[r] && held_start[r] == start)
            || (rd_load[r] && rd_entry.desc.start == start);
        always_comb begin
          ahead = 1'b0;
          for (int i = 0; i < DEPTH; i++) begin
            if (offset(i, rd_ptr[r]) < unread[r] && store[i].desc.start == start) begin
              ahead = 1'b1;
            end
          end
        end

        assign inv_cross[j][r] = !busy || current || ahead;
      end else begin : g_none
        assign inv_cross[j][r] = 1'b1;
      end
    end
  end

  // Watched block. It sits in the open entry while its input is open, in
  // the store from the cycle after its write until every reader has taken
  // it, and in each holder from its load until it fires.
  logic               inv_watch;
  logic               watch_clock;
  logic               watch_input;
  logic               watch_write;
  logic               watch_kept;
  logic [ TIME_W-1:0] watch_entry_age;
  logic [READERS-1:0] inv_watch_reader;

  assign watch_entry_age = age_of(watch_entry.desc.start);

  assign watch_clock = watch_entry_age == TIME_W'(watch_age) && watch_age != '0
      && (watch_open || watch_done || watch_abort)
      && (watch_open == (watch_age <= LIFE_W'(T_BLOCK - 1)) || watch_abort);

  assign watch_input = (!watch_open
      || (open && !watch_abort && open_entry == watch_entry
          && watch_age == LIFE_W'(open_age) + 1'b1))
      && (!watch_done || (!watch_open && !watch_abort && watch_age >= LIFE_W'(T_BLOCK)))
      && (!open || open_entry.desc.start != watch_entry.desc.start || watch_open);

  assign watch_write = (!(watch_done && watch_age == LIFE_W'(T_BLOCK))
      || (store_write && open_entry == watch_entry))
      && (!store_write || open_entry.desc.start != watch_entry.desc.start || watch_done);

  assign watch_kept = (watch_stored || watch_loaded == '0)
      && (!watch_stored || 32'(watch_index) < DEPTH)
      && (!watch_stored || watch_loaded[OUT_READER] || store[watch_index] == watch_entry)
      && (!watch_loaded[OUT_READER] || watch_loaded == '1);

  assign inv_watch = !watch_live || (watch_clock && watch_input && watch_write && watch_kept);

  for (genvar r = 0; r < READERS; r++) begin : g_inv_watch
    localparam int FIRE = fire_age(r);
    logic [ ADDR_W-1:0] previous;
    logic [LEVEL_W-1:0] ahead;

    assign previous = rd_ptr[r][ADDR_W-1:0] == '0 ? ADDR_W'(DEPTH - 1)
        : rd_ptr[r][ADDR_W-1:0] - 1'b1;

    assign ahead = offset(watch_index, rd_ptr[r]);

    assign inv_watch_reader[r] = !watch_stored
        || (watch_loaded[r]
            ? (watch_age > LIFE_W'(FIRE) || (held[r] && held_start[r] == watch_entry.desc.start
                                         && fields_ok[r]))
            : (watch_age < LIFE_W'(FIRE)
               && ((rd_load[r] && rd_entry == watch_entry && previous == watch_index)
                   || ahead < unread[r])));
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init);
    assume (rst_n || !(blk_start || blk_done || blk_abort));
    assume (input_ok);
    assume (ABORTS || !blk_abort);
  end

  f_fire :
  assert property (@(posedge clk) !rst_n || fire_ok == '1);

  f_fire_only :
  assert property (@(posedge clk) !rst_n || only_ok == '1);

  f_load :
  assert property (@(posedge clk) !rst_n || load_ok == '1);

  i_open :
  assert property (@(posedge clk) !rst_n || inv_open);

  i_write :
  assert property (@(posedge clk) !rst_n || inv_write);

  i_entry :
  assert property (@(posedge clk) !rst_n || inv_entry == '1);

  i_newest :
  assert property (@(posedge clk) !rst_n || inv_newest);

  i_used :
  assert property (@(posedge clk) !rst_n || inv_used);

  i_reader :
  assert property (@(posedge clk) !rst_n || inv_reader == '1);

  i_passed :
  assert property (@(posedge clk) !rst_n || inv_passed == '1);

  i_cross :
  assert property (@(posedge clk) !rst_n || inv_cross == '1);

  i_watch :
  assert property (@(posedge clk) !rst_n || inv_watch);

  i_watch_reader :
  assert property (@(posedge clk) !rst_n || inv_watch_reader == '1);

  c_second_out :
  cover property (@(posedge clk)
      rst_n && out_fired && fire_hit[OUT_READER] && fields_ok[OUT_READER]);

endmodule
