// ============================================================================
// tb_sweep_implied_model.svh : reference sweep over real and implied levels
// ============================================================================

// The model works on the books as the testbench rested them (queue and
// records) and writes the expected events of one sweep. Real levels fill
// whole before the next price is chosen, because implied prices do not
// change while the aggressor's own book is swept.

free_entry_t model_freed[$];

// Source levels changed by the implied run under way that still hold
// orders, each with the spread of its relation and its source number
typedef struct {
  int spread;
  int source;
  int instr;
  bit side;
  int level;
} model_pending_t;

model_pending_t model_pending[$];

function automatic bit model_reaches(bit side, int limit, int level);
  return (side == SIDE_BUY) ? (level <= limit) : (level >= limit);
endfunction

function automatic int model_visible(int instr, bit side, int level);
  int total = 0;
  for (int i = 0; i < queue[instr][side][level].size(); i++) begin
    total += records[queue[instr][side][level][i].slot].visible;
  end
  return total;
endfunction

function automatic int model_hidden(int instr, bit side, int level);
  int total = 0;
  for (int i = 0; i < queue[instr][side][level].size(); i++) begin
    record_t rec = records[queue[instr][side][level][i].slot];
    total += rec.open - rec.visible;
  end
  return total;
endfunction

// Best implied price opposite the aggressor, from the implied price table
function automatic bit model_candidate(input int target, input bit side, output int level,
                                       output int source_instr[2], output bit source_side[2],
                                       output int spread);
  bit found = 1'b0;
  bit ask = side == SIDE_BUY;
  level = 0;
  spread = 0;
  source_instr = '{0, 0};
  source_side = '{0, 0};
  for (int r = 0; r < RELATIONS; r++) begin
    int first_instr = REL_FRONT[r];
    int second_instr = REL_BACK[r];
    bit first_side = ask ? SIDE_SELL : SIDE_BUY;
    bit second_side = ask ? SIDE_BUY : SIDE_SELL;
    int offset = BASE[REL_FRONT[r]] - BASE[REL_BACK[r]] - BASE[REL_SPREAD[r]];
    int first_best;
    int second_best;
    int price;
    if (target == REL_FRONT[r]) begin
      first_instr = REL_SPREAD[r];
      second_side = first_side;
    end else if (target == REL_BACK[r]) begin
      second_instr = REL_SPREAD[r];
    end else if (target != REL_SPREAD[r]) begin
      continue;
    end
    first_best  = best_level(first_instr, first_side);
    second_best = best_level(second_instr, second_side);
    if (first_best < 0 || second_best < 0) continue;
    price = (target == REL_FRONT[r]) ? first_best + second_best - offset :
        first_best - second_best + offset;
    if (price < 0 || price > 255) continue;
    if (found && !(ask ? (price < level) : (price > level))) continue;
    found = 1'b1;
    level = price;
    source_instr = '{first_instr, second_instr};
    source_side = '{first_side, second_side};
    spread = REL_SPREAD[r];
  end
  return found;
endfunction

// The head of a level trades qty; a used-up iceberg shows again at the back
function automatic void model_take(int instr, bit side, int level, int qty);
  free_entry_t head = queue[instr][side][level][0];
  record_t rec = records[head.slot];
  rec.open -= QTY_W'(qty);
  rec.visible -= QTY_W'(qty);
  if (rec.visible == 0) begin
    void'(queue[instr][side][level].pop_front());
    if (rec.open != 0) begin
      rec.visible = (rec.display != 0 && rec.display < rec.open) ? rec.display : rec.open;
      queue[instr][side][level].push_back(head);
    end else begin
      model_freed.push_back(head);
    end
  end
  records[head.slot] = rec;
endfunction

function automatic void model_cancel(int instr, bit side, int level);
  model_freed.push_back(queue[instr][side][level].pop_front());
endfunction

// A source level that emptied reports at once, and one that still holds
// orders waits for the end of the run
function automatic void model_changed(int spread, int source, int instr, bit side, int level);
  foreach (model_pending[i]) begin
    if (model_pending[i].instr == instr && model_pending[i].side == side) begin
      model_pending.delete(i);
      break;
    end
  end
  if (queue[instr][side][level].size() == 0) begin
    expect_level(instr, side, level, 0);
  end else begin
    model_pending.push_back('{spread, source, instr, side, level});
  end
endfunction

// End of an implied run: by spread instrument number, then source order
function automatic void model_end_run();
  model_pending.sort(p) with (((GLOBAL + p.spread) << 1) + p.source);
  foreach (model_pending[i]) begin
    expect_level(model_pending[i].instr, model_pending[i].side, model_pending[i].level,
                 model_visible(model_pending[i].instr, model_pending[i].side, model_pending[i].level
                 ));
  end
  model_pending.delete();
endfunction

function automatic void model_sweep(input int instr, input bit side, input int limit, input int qty,
                                    input int stp, output int remaining, output bit stopped);
  remaining = qty;
  stopped   = 1'b0;
  model_freed.delete();
  model_pending.delete();
  while (remaining != 0 && !stopped) begin
    int real_level = best_level(instr, !side);
    bit real_ok = real_level >= 0 && model_reaches(side, limit, real_level);
    int implied_level;
    int source_instr[2];
    bit source_side[2];
    int spread;
    bit implied_ok = model_candidate(
        instr, side, implied_level, source_instr, source_side, spread
    ) && model_reaches(
        side, limit, implied_level
    );
    if (implied_ok && (!real_ok || better_level(!side, implied_level, real_level))) begin
      int level[2];
      free_entry_t head[2];
      record_t rec[2];
      bit same[2];
      int fill;
      for (int s = 0; s < 2; s++) begin
        level[s] = best_level(source_instr[s], source_side[s]);
        head[s]  = queue[source_instr[s]][source_side[s]][level[s]][0];
        rec[s]   = records[head[s].slot];
        same[s]  = (stp != STP_NONE) && (rec[s].firm == AGG_FIRM);
      end
      if (same[0] || same[1]) begin
        if (stp == STP_AGGRESSOR) begin
          stopped = 1'b1;
          break;
        end
        for (int s = 0; s < 2; s++) begin
          if (same[s]) begin
            expect_cancel(source_instr[s], source_side[s], head[s], rec[s].open);
            model_cancel(source_instr[s], source_side[s], level[s]);
            model_changed(spread, s, source_instr[s], source_side[s], level[s]);
          end
        end
        stopped = stp == STP_BOTH;
        continue;
      end
      fill = remaining;
      if (rec[0].visible < fill) fill = rec[0].visible;
      if (rec[1].visible < fill) fill = rec[1].visible;
      expect_aggressor(instr, side, fill, remaining - fill, implied_level);
      for (int s = 0; s < 2; s++) begin
        expect_source(source_instr[s], source_side[s], head[s], fill, rec[s].open - fill, level[s]);
      end
      for (int s = 0; s < 2; s++) model_take(source_instr[s], source_side[s], level[s], fill);
      for (int s = 0; s < 2; s++) begin
        model_changed(spread, s, source_instr[s], source_side[s], level[s]);
      end
      remaining -= fill;
    end else if (real_ok) begin
      bit changed = 1'b0;
      model_end_run();
      while (queue[instr][!side][real_level].size() != 0 && remaining != 0 && !stopped) begin
        free_entry_t head = queue[instr][!side][real_level][0];
        record_t rec = records[head.slot];
        if (stp != STP_NONE && rec.firm == AGG_FIRM) begin
          if (stp == STP_AGGRESSOR) begin
            stopped = 1'b1;
          end else begin
            expect_cancel(instr, !side, head, rec.open);
            model_cancel(instr, !side, real_level);
            changed = 1'b1;
            stopped = stp == STP_BOTH;
          end
        end else begin
          int fill = (remaining < rec.visible) ? remaining : rec.visible;
          expect_fill(instr, side, head, fill, remaining - fill, real_level, rec.open - fill);
          model_take(instr, !side, real_level, fill);
          remaining -= fill;
          changed = 1'b1;
        end
      end
      if (changed) expect_level(instr, !side, real_level, model_visible(instr, !side, real_level));
    end else begin
      break;
    end
  end
  model_end_run();
endfunction

// ============================================================================
// Book after the sweep
// ============================================================================

task automatic check_books(string name);
  for (int i = 0; i < INSTRS; i++) begin
    for (int side = 0; side < 2; side++) begin
      int best = best_level(i, side);
      check_best({name, " best"}, i, side, best >= 0, (best < 0) ? 0 : best);
      for (int level = 0; level < NUM_LEVELS; level++) begin
        if (queue[i][side][level].size() != 0) begin
          check_level({name, " level"}, i, side, level, model_visible(i, side, level), model_hidden(
                      i, side, level), queue[i][side][level][0], queue[i][side][level][$]);
          for (int k = 0; k < queue[i][side][level].size(); k++) begin
            check_order({name, " order"}, queue[i][side][level][k],
                        records[queue[i][side][level][k].slot].open,
                        records[queue[i][side][level][k].slot].visible);
          end
        end
      end
    end
  end
  check_freed({name, " frees"}, model_freed);
endtask
