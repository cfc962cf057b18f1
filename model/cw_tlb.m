-- Conwy-RMA translation pipeline model

const
  CLIENTS: 2;
  DEPTH: 2;
  WALKS: 2;
  PAGES: 2;
  REQUESTS: 2;
  INVALIDATIONS: 2;

  -- Set false to get the rule as the architecture first stated it.
  JOIN_SKIPS_STALE_WALK: true;
  JOIN_TAKES_RETURNING_WALK: true;
  SWEEP_FLIPS_AT_END: true;
  RETURN_IN_COMMAND_CYCLE_IS_STALE: true;

type
  Client: 0..CLIENTS-1;
  Page: 0..PAGES-1;
  WalkId: 0..WALKS-1;
  Epoch: 0..1;
  Version: 0..INVALIDATIONS;
  Charge: 0..CLIENTS*DEPTH+WALKS;

  -- one set per page, one way per set
  Entry: record
    valid: boolean;
    version: Version;
  end;

  Walk: record
    busy: boolean;
    page: Page;
    version: Version;
    stale: boolean;
    epoch: Epoch;
  end;

  Lookup: record
    valid: boolean;
    client: Client;
    page: Page;
    epoch: Epoch;
    hit: boolean;
    version: Version;
  end;

  State: enum { LOOKUP, WAITING, READY };

  Result: record
    state: State;
    page: Page;
    epoch: Epoch;
    walk: WalkId;
    version: Version;
  end;

  Buffer: record
    count: 0..DEPTH;
    entry: array [0..DEPTH-1] of Result;
  end;

  Phase: enum { IDLE, SWEEP, DRAIN };

var
  page_table: array [Page] of Version;
  required: array [Page] of Version;
  sets: array [Page] of Entry;
  walks: array [WalkId] of Walk;
  compare: Lookup;
  buffers: array [Client] of Buffer;
  requests_left: array [Client] of 0..REQUESTS;
  epoch: Epoch;
  count: array [Epoch] of Charge;
  phase: Phase;
  old_epoch: Epoch;
  sweep_set: Page;
  target: array [Page] of Version;
  invalidations_left: 0..INVALIDATIONS;

-- helpers

function joinable(w: WalkId; p: Page): boolean;
begin
  return walks[w].busy & walks[w].page = p
       & (!JOIN_SKIPS_STALE_WALK | !walks[w].stale);
end;

function compare_holds(): boolean;
begin
  return compare.valid & !compare.hit
       & !(exists w: WalkId do joinable(w, compare.page) endexists)
       & !(exists w: WalkId do !walks[w].busy endexists);
end;

function lookup_index(c: Client): 0..DEPTH-1;
begin
  for i: 0..DEPTH-1 do
    if i < buffers[c].count & buffers[c].entry[i].state = LOOKUP then
      return i;
    end;
  end;
  error "compare stage has no result slot";
end;

procedure clear_set(p: Page);
begin
  sets[p].valid := false;
  undefine sets[p].version;
end;

procedure free_walk(w: WalkId);
begin
  undefine walks[w];
  walks[w].busy := false;
end;

procedure mark_ready(var r: Result; v: Version);
begin
  r.state := READY;
  r.version := v;
  undefine r.walk;
end;

function holders(e: Epoch): Charge;
var n: Charge;
begin
  n := 0;
  for w: WalkId do
    if walks[w].busy then
      if walks[w].epoch = e then
        n := n + 1;
      end;
    end;
  end;
  for c: Client do
    for k: 0..DEPTH-1 do
      if k < buffers[c].count then
        if buffers[c].entry[k].epoch = e then
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

function quiet(): boolean;
begin
  return !compare.valid & phase = IDLE
       & (forall c: Client do buffers[c].count = 0 endforall);
end;

startstate
begin
  for p: Page do
    page_table[p] := 0;
    required[p] := 0;
    clear_set(p);
    undefine target[p];
  end;
  for w: WalkId do
    free_walk(w);
  end;
  undefine compare;
  compare.valid := false;
  for c: Client do
    undefine buffers[c];
    buffers[c].count := 0;
    requests_left[c] := REQUESTS;
  end;
  epoch := 0;
  count[0] := 0;
  count[1] := 0;
  phase := IDLE;
  undefine old_epoch;
  undefine sweep_set;
  invalidations_left := INVALIDATIONS;
end;

-- One rule firing is one clock cycle. The inputs are a lookup request
-- (CLIENTS means none), a walk return (WALKS means none), an invalidation
-- command (PAGES means a sweep, PAGES + 1 none) and a client access (CLIENTS
-- means none). Every update below reads the state as it was at the start of
-- the cycle.
ruleset request: 0..CLIENTS; page: Page; ret: 0..WALKS;
        command: 0..PAGES+1; use: 0..CLIENTS do
  rule "clock"
    (request < CLIENTS
     -> (!compare_holds() & buffers[request].count < DEPTH
         & requests_left[request] > 0))
    & (request = CLIENTS -> page = 0)
    & (ret < WALKS -> walks[ret].busy)
    & (command <= PAGES -> (phase = IDLE & invalidations_left > 0))
    & (use < CLIENTS
       -> (buffers[use].count > 0 & buffers[use].entry[0].state = READY))
  ==>
  var
    start_walks: array [WalkId] of Walk;
    start_sets: array [Page] of Entry;
    start_compare: Lookup;
    start_epoch: Epoch;
    start_count: array [Epoch] of Charge;
    start_phase: Phase;
    returned: Walk;
    fill: boolean;
    joined: boolean;
    placed: boolean;
    i: 0..DEPTH-1;
    flip: boolean;
  begin
    start_walks := walks;
    start_sets := sets;
    start_compare := compare;
    start_epoch := epoch;
    start_count := count;
    start_phase := phase;
    fill := false;
    flip := false;

    -- update the page table ahead of the command
    if command < PAGES then
      page_table[command] := page_table[command] + 1;
      for p: Page do
        target[p] := page_table[p];
      end;
    elsif command = PAGES then
      for p: Page do
        page_table[p] := page_table[p] + 1;
        target[p] := page_table[p];
      end;
    end;

    -- return a walk to the requests waiting at the start of the cycle
    if ret < WALKS then
      returned := start_walks[ret];
      for c: Client do
        for k: 0..DEPTH-1 do
          if k < buffers[c].count then
            if buffers[c].entry[k].state = WAITING
               & buffers[c].entry[k].walk = ret then
              mark_ready(buffers[c].entry[k], returned.version);
            end;
          end;
        end;
      end;
      fill := !returned.stale
            & !(RETURN_IN_COMMAND_CYCLE_IS_STALE & command <= PAGES);
      count[returned.epoch] := count[returned.epoch] - 1;
      free_walk(ret);
    end;

    -- compare stage
    if start_compare.valid then
      i := lookup_index(start_compare.client);
      if start_compare.hit then
        mark_ready(buffers[start_compare.client].entry[i], start_compare.version);
        compare.valid := false;
      else
        joined := false;
        for w: WalkId do
          if !joined & start_walks[w].busy & start_walks[w].page = start_compare.page
             & (!JOIN_SKIPS_STALE_WALK | !start_walks[w].stale) then
            joined := true;
            if JOIN_TAKES_RETURNING_WALK & w = ret then
              mark_ready(buffers[start_compare.client].entry[i], start_walks[w].version);
            else
              buffers[start_compare.client].entry[i].state := WAITING;
              buffers[start_compare.client].entry[i].walk := w;
            end;
          end;
        end;
        if !joined then
          placed := false;
          for w: WalkId do
            if !placed & !start_walks[w].busy then
              placed := true;
              walks[w].busy := true;
              walks[w].page := start_compare.page;
              walks[w].version := page_table[start_compare.page];
              walks[w].stale := false;
              walks[w].epoch := start_epoch;
              count[start_epoch] := count[start_epoch] + 1;
              buffers[start_compare.client].entry[i].state := WAITING;
              buffers[start_compare.client].entry[i].walk := w;
            end;
          end;
        end;
        if joined | placed then
          compare.valid := false;
        end;
      end;
      if !compare.valid then
        undefine compare;
        compare.valid := false;
      end;
    end;

    -- set read stage
    if request < CLIENTS then
      compare.valid := true;
      compare.client := request;
      compare.page := page;
      compare.epoch := start_epoch;
      compare.hit := start_sets[page].valid;
      if start_sets[page].valid then
        compare.version := start_sets[page].version;
      end;
      count[start_epoch] := count[start_epoch] + 1;
      alias b: buffers[request] do
        undefine b.entry[b.count];
        b.entry[b.count].state := LOOKUP;
        b.entry[b.count].page := page;
        b.entry[b.count].epoch := start_epoch;
        b.count := b.count + 1;
      end;
      requests_left[request] := requests_left[request] - 1;
    end;

    -- client access and release
    if use < CLIENTS then
      alias b: buffers[use] do
        assert b.entry[0].version >= required[b.entry[0].page]
          "access uses a translation after its invalidation completed";
        count[b.entry[0].epoch] := count[b.entry[0].epoch] - 1;
        for k: 0..DEPTH-2 do
          if k + 1 < b.count then
            b.entry[k] := b.entry[k + 1];
          end;
        end;
        b.count := b.count - 1;
        undefine b.entry[b.count];
      end;
    end;

    -- invalidation
    switch start_phase
    case IDLE:
      if command <= PAGES then
        invalidations_left := invalidations_left - 1;
        assert start_count[1 - start_epoch] = 0 "idle epoch still charged";
        for w: WalkId do
          if start_walks[w].busy & w != ret then
            assert start_walks[w].epoch = start_epoch "walk charged to an old epoch";
            walks[w].stale := true;
          end;
        end;
        old_epoch := start_epoch;
        if command < PAGES then
          clear_set(command);
          flip := true;
          phase := DRAIN;
        else
          clear_set(0);
          sweep_set := 1;
          flip := !SWEEP_FLIPS_AT_END;
          phase := SWEEP;
        end;
      end;
    case SWEEP:
      clear_set(sweep_set);
      if sweep_set = PAGES - 1 then
        flip := SWEEP_FLIPS_AT_END;
        undefine sweep_set;
        phase := DRAIN;
      else
        sweep_set := sweep_set + 1;
      end;
    case DRAIN:
      if start_count[old_epoch] = 0 then
        for p: Page do
          required[p] := target[p];
        end;
        undefine target;
        undefine old_epoch;
        phase := IDLE;
      end;
    end;
    if flip then
      epoch := 1 - start_epoch;
    end;

    -- fill after the clears of the same cycle
    if fill then
      sets[returned.page].valid := true;
      sets[returned.page].version := returned.version;
    end;
  end;
end;

invariant "waiting request has its walk"
  forall c: Client do
    forall k: 0..DEPTH-1 do
      (k < buffers[c].count & buffers[c].entry[k].state = WAITING)
        -> (walks[buffers[c].entry[k].walk].busy
            & walks[buffers[c].entry[k].walk].page = buffers[c].entry[k].page)
    endforall
  endforall;

invariant "charges match holders"
  forall e: Epoch do
    count[e] = holders(e)
  endforall;

liveness "every request answered and every invalidation complete"
  quiet();
