-- Conwy-RMA message model

const
  CONTEXTS: 2;
  TAGS: 2;
  COMMANDS: 2;
  GENERATIONS: 4;
  INCARNATIONS: 3;
  LIVES: 3;
  CHANNEL_DEPTH: 3;
  REQUEST_LIMIT: 2;
  RESPONSE_LIMIT: 2;
  SLOTS: 2;
  CHUNK_DEPTH: 2;
  WRITE_DEPTH: 2;
  ORIGIN_WRITES: 2;
  RESETS: 1;
  TEARDOWNS: 1;

  -- Set false to get the rule as the architecture first stated it.
  NACK_DRAINS_TAG: true;
  HAZARD_SINGLE_UPDATE: true;

type
  Ctx: scalarset(CONTEXTS);
  TagId: scalarset(TAGS);
  CmdId: 0..COMMANDS-1;
  CmdCount: 0..COMMANDS;
  Generation: 0..GENERATIONS-1;
  Incarnation: 0..INCARNATIONS-1;
  Life: 0..LIVES-1;
  Chunk: 0..1;
  Count2: 0..2;
  Inbound: 0..3;

  Kind: enum { PUT_OP, GET_OP, AMO_OP };
  PacketType: enum { PUT_HEAD, PUT_TAIL, ABORT, GET_REQ, AMO_REQ,
                     GET_RSP, AMO_RSP, ACK, NACK };
  Outcome: enum { PENDING, SUCCESS, FAILED, LOST };

  Packet: record
    ptype: PacketType;
    ctx: Ctx;
    inc: Incarnation;
    tag: TagId;
    gen: Generation;
    cmd: CmdId;
    chunk: Chunk;
    poison: boolean;
  end;

  Channel: record
    count: 0..CHANNEL_DEPTH;
    entry: array [0..CHANNEL_DEPTH-1] of Packet;
  end;

  OriginContext: record
    enabled: boolean;
    teardown: boolean;
    inc: Incarnation;
  end;

  Tag: record
    busy: boolean;
    gen: Generation;
    ctx: Ctx;
    cmd: CmdId;
    closing: boolean;
    reserved: Count2;
    written: Count2;
  end;

  OriginWrite: record
    valid: boolean;
    issued: boolean;
    tag: TagId;
    gen: Generation;
    cmd: CmdId;
  end;

  TargetContext: record
    enabled: boolean;
    teardown: boolean;
    life: Life;
    inbound: Inbound;
  end;

  Slot: record
    cmd: CmdId;
    ctx: Ctx;
    inc: Incarnation;
    tag: TagId;
    gen: Generation;
    life: Life;
    refused: boolean;
    failed: boolean;
    complete: boolean;
    writes: Count2;
  end;

  ChunkWrite: record
    cmd: CmdId;
    on_word: boolean;
    checked: boolean;
  end;

  MemoryWrite: record
    cmd: CmdId;
    on_word: boolean;
  end;

  Stage: enum { IDLE, GET_SEND, AMO_WAIT, AMO_CHECKED, AMO_WRITE,
                AMO_RESPOND, REFUSE };

  Responder: record
    stage: Stage;
    cmd: CmdId;
    ctx: Ctx;
    inc: Incarnation;
    tag: TagId;
    gen: Generation;
    life: Life;
    chunk: Chunk;
  end;

var
  -- origin node
  issued: CmdCount;
  cmd_ctx: array [CmdId] of Ctx;
  cmd_kind: array [CmdId] of Kind;
  outcome: array [CmdId] of Outcome;
  queue_valid: boolean;
  queue_cmd: CmdId;
  tail_pending: boolean;
  tail_tag: TagId;
  octx: array [Ctx] of OriginContext;
  tags: array [TagId] of Tag;
  owrites: array [0..ORIGIN_WRITES-1] of OriginWrite;

  -- network
  request: Channel;
  response: Channel;

  -- target node
  tctx: array [Ctx] of TargetContext;
  slots: array [0..SLOTS-1] of Slot;
  slot_count: 0..SLOTS;
  chunks: array [0..CHUNK_DEPTH-1] of ChunkWrite;
  chunk_count: 0..CHUNK_DEPTH;
  writes: array [0..WRITE_DEPTH-1] of MemoryWrite;
  write_count: 0..WRITE_DEPTH;
  open_cmd: CmdId;
  resync: boolean;
  rsp: Responder;
  hazard: boolean;
  touched: boolean;
  last_put: CmdId;

  -- budgets
  resets_left: 0..RESETS;
  teardowns_left: 0..TEARDOWNS;

-- channel helpers

procedure push(var ch: Channel; p: Packet);
begin
  assert ch.count < CHANNEL_DEPTH "channel overflow";
  ch.entry[ch.count] := p;
  ch.count := ch.count + 1;
end;

procedure pop(var ch: Channel);
begin
  for i: 0..CHANNEL_DEPTH-2 do
    if i + 1 < ch.count then
      ch.entry[i] := ch.entry[i + 1];
    end;
  end;
  ch.count := ch.count - 1;
  undefine ch.entry[ch.count];
end;

function packet(ptype: PacketType; ctx: Ctx; inc: Incarnation; tag: TagId;
                gen: Generation; cmd: CmdId): Packet;
var p: Packet;
begin
  undefine p;
  p.ptype := ptype;
  p.ctx := ctx;
  p.inc := inc;
  p.tag := tag;
  p.gen := gen;
  p.cmd := cmd;
  return p;
end;

-- outcome bookkeeping

procedure finish(cmd: CmdId; result: Outcome);
begin
  assert outcome[cmd] = PENDING "command ends twice";
  outcome[cmd] := result;
end;

procedure free_tag(t: TagId; result: Outcome; bump: boolean);
begin
  finish(tags[t].cmd, result);
  tags[t].busy := false;
  if bump then
    tags[t].gen := tags[t].gen + 1;
  end;
  undefine tags[t].ctx;
  undefine tags[t].cmd;
  undefine tags[t].closing;
  undefine tags[t].reserved;
  undefine tags[t].written;
end;

function origin_writes_of(cmd: CmdId): boolean;
begin
  return exists w: 0..ORIGIN_WRITES-1 do
    owrites[w].valid & owrites[w].cmd = cmd
  endexists;
end;

function response_matches(p: Packet): boolean;
begin
  return tags[p.tag].busy & tags[p.tag].gen = p.gen
       & octx[p.ctx].enabled & octx[p.ctx].inc = p.inc;
end;

function origin_write_free(): boolean;
begin
  return exists w: 0..ORIGIN_WRITES-1 do !owrites[w].valid endexists;
end;

-- target helpers

function live(c: Ctx; l: Life): boolean;
begin
  return tctx[c].enabled & tctx[c].life = l;
end;

function slot_of(cmd: CmdId): 0..SLOTS-1;
begin
  for s: 0..SLOTS-1 do
    if s < slot_count & slots[s].cmd = cmd then
      return s;
    end;
  end;
  error "no slot for write";
end;

function word_write_issued(): boolean;
begin
  return exists w: 0..WRITE_DEPTH-1 do
    w < write_count & writes[w].on_word
  endexists;
end;

function target_work_of(cmd: CmdId): boolean;
begin
  return (exists w: 0..WRITE_DEPTH-1 do
            w < write_count & writes[w].cmd = cmd endexists)
       | (exists k: 0..CHUNK_DEPTH-1 do
            k < chunk_count & chunks[k].cmd = cmd endexists);
end;

procedure push_chunk(cmd: CmdId; on_word: boolean);
begin
  chunks[chunk_count].cmd := cmd;
  chunks[chunk_count].on_word := on_word;
  chunks[chunk_count].checked := false;
  chunk_count := chunk_count + 1;
end;

procedure pop_chunk();
begin
  for k: 0..CHUNK_DEPTH-2 do
    if k + 1 < chunk_count then
      chunks[k] := chunks[k + 1];
    end;
  end;
  chunk_count := chunk_count - 1;
  undefine chunks[chunk_count];
end;

procedure pop_write();
begin
  for k: 0..WRITE_DEPTH-2 do
    if k + 1 < write_count then
      writes[k] := writes[k + 1];
    end;
  end;
  write_count := write_count - 1;
  undefine writes[write_count];
end;

procedure pop_slot();
begin
  for s: 0..SLOTS-2 do
    if s + 1 < slot_count then
      slots[s] := slots[s + 1];
    end;
  end;
  slot_count := slot_count - 1;
  undefine slots[slot_count];
end;

procedure responder_idle();
begin
  undefine rsp;
  rsp.stage := IDLE;
end;

function ingress_ready(): boolean;
var p: Packet;
begin
  p := request.entry[0];
  switch p.ptype
  case PUT_HEAD:
    return slot_count < SLOTS & chunk_count < CHUNK_DEPTH;
  case PUT_TAIL:
    return chunk_count < CHUNK_DEPTH;
  case GET_REQ, AMO_REQ:
    return rsp.stage = IDLE;
  else
    return true;
  end;
end;

function quiet(): boolean;
begin
  return !queue_valid & !tail_pending
       & (forall t: TagId do !tags[t].busy endforall)
       & !(exists w: 0..ORIGIN_WRITES-1 do owrites[w].valid endexists)
       & request.count = 0 & response.count = 0
       & slot_count = 0 & chunk_count = 0 & write_count = 0
       & rsp.stage = IDLE
       & (forall c: Ctx do !octx[c].teardown & !tctx[c].teardown endforall)
       & (forall i: CmdId do i < issued -> outcome[i] != PENDING endforall);
end;

startstate
begin
  issued := 0;
  for i: CmdId do
    undefine cmd_ctx[i];
    undefine cmd_kind[i];
    outcome[i] := PENDING;
  end;
  queue_valid := false;
  undefine queue_cmd;
  tail_pending := false;
  undefine tail_tag;
  for c: Ctx do
    octx[c].enabled := true;
    octx[c].teardown := false;
    octx[c].inc := 0;
    tctx[c].enabled := true;
    tctx[c].teardown := false;
    tctx[c].life := 0;
    tctx[c].inbound := 0;
  end;
  for t: TagId do
    undefine tags[t];
    tags[t].busy := false;
    tags[t].gen := 0;
  end;
  for w: 0..ORIGIN_WRITES-1 do
    undefine owrites[w];
    owrites[w].valid := false;
  end;
  undefine request;
  request.count := 0;
  undefine response;
  response.count := 0;
  undefine slots;
  slot_count := 0;
  undefine chunks;
  chunk_count := 0;
  undefine writes;
  write_count := 0;
  undefine open_cmd;
  resync := false;
  responder_idle();
  hazard := false;
  undefine touched;
  undefine last_put;
  resets_left := RESETS;
  teardowns_left := TEARDOWNS;
end;

-- origin doorbell and requester

ruleset c: Ctx; k: Kind do
  rule "doorbell accepted"
    issued < COMMANDS & !queue_valid
    & octx[c].enabled & !octx[c].teardown
  ==>
  begin
    cmd_ctx[issued] := c;
    cmd_kind[issued] := k;
    queue_valid := true;
    queue_cmd := issued;
    issued := issued + 1;
  end;
end;

rule "requester aborts command of context in teardown"
  queue_valid & octx[cmd_ctx[queue_cmd]].teardown
==>
begin
  finish(queue_cmd, FAILED);
  queue_valid := false;
  undefine queue_cmd;
end;

ruleset t: TagId do
  rule "requester sends request"
    queue_valid & !octx[cmd_ctx[queue_cmd]].teardown & !tail_pending
    & !tags[t].busy & request.count < REQUEST_LIMIT
  ==>
  var c: Ctx;
  begin
    c := cmd_ctx[queue_cmd];
    assert octx[c].enabled "queued command of a disabled context";

    tags[t].busy := true;
    tags[t].ctx := c;
    tags[t].cmd := queue_cmd;
    tags[t].closing := false;
    tags[t].reserved := 0;
    tags[t].written := 0;

    switch cmd_kind[queue_cmd]
    case PUT_OP:
      push(request, packet(PUT_HEAD, c, octx[c].inc, t, tags[t].gen, queue_cmd));
      tail_pending := true;
      tail_tag := t;
    case GET_OP:
      push(request, packet(GET_REQ, c, octx[c].inc, t, tags[t].gen, queue_cmd));
    case AMO_OP:
      push(request, packet(AMO_REQ, c, octx[c].inc, t, tags[t].gen, queue_cmd));
    end;
    queue_valid := false;
    undefine queue_cmd;
  end;
end;

ruleset poison: boolean do
  rule "requester sends put tail"
    tail_pending & request.count < REQUEST_LIMIT
  ==>
  var p: Packet;
  begin
    alias t: tags[tail_tag] do
      p := packet(PUT_TAIL, t.ctx, octx[t.ctx].inc, tail_tag, t.gen, t.cmd);
    end;
    p.poison := poison;
    push(request, p);
    tail_pending := false;
    undefine tail_tag;
  end;
end;

-- origin response lane and tags

rule "response lane takes packet"
  response.count > 0
  & !(response.entry[0].ptype = GET_RSP & response_matches(response.entry[0])
      & !tags[response.entry[0].tag].closing & !origin_write_free())
==>
var p: Packet; placed: boolean;
begin
  p := response.entry[0];
  pop(response);

  if response_matches(p) then
    alias t: tags[p.tag] do
      assert t.cmd = p.cmd "response accepted for another command";
      switch p.ptype
      case GET_RSP:
        -- reserve the write in the same update as the check
        if !t.closing then
          t.reserved := t.reserved + 1;
          placed := false;
          for w: 0..ORIGIN_WRITES-1 do
            if !placed & !owrites[w].valid then
              owrites[w].valid := true;
              owrites[w].issued := false;
              owrites[w].tag := p.tag;
              owrites[w].gen := p.gen;
              owrites[w].cmd := p.cmd;
              placed := true;
            end;
          end;
        end;
      case AMO_RSP:
        if !t.closing then
          free_tag(p.tag, SUCCESS, false);
        end;
      case ACK:
        if !t.closing then
          free_tag(p.tag, SUCCESS, false);
        end;
      case NACK:
        if NACK_DRAINS_TAG then
          t.closing := true;
        else
          free_tag(p.tag, FAILED, false);
        end;
      else
        error "unexpected packet on the response channel";
      end;
    end;
  end;
end;

ruleset w: 0..ORIGIN_WRITES-1 do
  rule "origin write issues"
    owrites[w].valid & !owrites[w].issued
  ==>
  begin
    assert outcome[owrites[w].cmd] = PENDING "get data written after its command ended";
    owrites[w].issued := true;
  end;

  rule "origin write completes"
    owrites[w].valid & owrites[w].issued
  ==>
  var t: TagId; g: Generation; cmd: CmdId;
  begin
    t := owrites[w].tag;
    g := owrites[w].gen;
    cmd := owrites[w].cmd;
    assert outcome[cmd] = PENDING "get data acknowledged after its command ended";
    undefine owrites[w];
    owrites[w].valid := false;

    -- drop a byte or B update whose generation is stale
    if tags[t].busy & tags[t].gen = g then
      tags[t].reserved := tags[t].reserved - 1;
      tags[t].written := tags[t].written + 1;
      if tags[t].written = 2 & tags[t].reserved = 0 & !tags[t].closing then
        assert !origin_writes_of(cmd) "notification before the data's B";
        free_tag(t, SUCCESS, false);
      end;
    end;
  end;
end;

ruleset t: TagId do
  -- The timer starts once the request's last beat has left.
  rule "timeout scanner marks tag"
    tags[t].busy & !tags[t].closing & !(tail_pending & tail_tag = t)
  ==>
  begin
    tags[t].closing := true;
  end;

  rule "failed tag is freed"
    tags[t].busy & tags[t].closing & tags[t].reserved = 0
  ==>
  begin
    assert !origin_writes_of(tags[t].cmd) "error notification before the data's B";
    free_tag(t, FAILED, true);
  end;
end;

-- origin teardown, enable and reset

ruleset c: Ctx do
  rule "origin teardown starts"
    teardowns_left > 0 & octx[c].enabled & !octx[c].teardown
  ==>
  begin
    teardowns_left := teardowns_left - 1;
    octx[c].teardown := true;
  end;

  rule "origin teardown completes"
    octx[c].teardown
    & !(queue_valid & cmd_ctx[queue_cmd] = c)
    & !(tail_pending & tags[tail_tag].ctx = c)
    & (forall t: TagId do !(tags[t].busy & tags[t].ctx = c) endforall)
  ==>
  begin
    octx[c].teardown := false;
    octx[c].enabled := false;
  end;

  rule "origin context enabled with new incarnation"
    !octx[c].enabled & !octx[c].teardown & octx[c].inc < INCARNATIONS - 1
  ==>
  begin
    octx[c].enabled := true;
    octx[c].inc := octx[c].inc + 1;
  end;
end;

rule "origin node reset"
  resets_left > 0
==>
begin
  resets_left := resets_left - 1;

  -- the switch ends a cut packet with an abort beat
  if tail_pending then
    push(request, packet(ABORT, tags[tail_tag].ctx, 0, tail_tag, 0, tags[tail_tag].cmd));
    undefine request.entry[request.count - 1].inc;
    undefine request.entry[request.count - 1].gen;
  end;
  tail_pending := false;
  undefine tail_tag;

  if queue_valid then
    finish(queue_cmd, LOST);
  end;
  queue_valid := false;
  undefine queue_cmd;

  for t: TagId do
    if tags[t].busy then
      finish(tags[t].cmd, LOST);
    end;
    undefine tags[t];
    tags[t].busy := false;
    tags[t].gen := 0;
  end;
  for w: 0..ORIGIN_WRITES-1 do
    undefine owrites[w];
    owrites[w].valid := false;
  end;

  -- incarnations are kept by software across the reset
  for c: Ctx do
    octx[c].enabled := false;
    octx[c].teardown := false;
  end;
end;

-- target ingress and request lane

rule "ingress takes request packet"
  request.count > 0 & ingress_ready()
==>
var p: Packet; s: 0..SLOTS-1; accept: boolean;
begin
  p := request.entry[0];
  pop(request);
  accept := tctx[p.ctx].enabled & !tctx[p.ctx].teardown;

  switch p.ptype
  case PUT_HEAD:
    assert isundefined(open_cmd) "head inside an open packet";
    resync := false;
    s := slot_count;
    slot_count := slot_count + 1;
    slots[s].cmd := p.cmd;
    slots[s].ctx := p.ctx;
    slots[s].inc := p.inc;
    slots[s].tag := p.tag;
    slots[s].gen := p.gen;
    slots[s].life := tctx[p.ctx].life;
    slots[s].refused := !accept;
    slots[s].failed := false;
    slots[s].complete := false;
    if accept then
      tctx[p.ctx].inbound := tctx[p.ctx].inbound + 1;
      slots[s].writes := 1;
      push_chunk(p.cmd, true);
    else
      slots[s].writes := 0;
    end;
    open_cmd := p.cmd;

  case PUT_TAIL, ABORT:
    if isundefined(open_cmd) then
      -- after a reset the ingress drops beats until the next head
      assert resync "tail without an open packet";
    else
      assert open_cmd = p.cmd "tail of another packet";
      s := slot_of(p.cmd);
      if !slots[s].refused then
        if p.ptype = ABORT | p.poison then
          slots[s].failed := true;
        else
          slots[s].writes := slots[s].writes + 1;
          push_chunk(p.cmd, false);
        end;
      end;
      slots[s].complete := true;
      undefine open_cmd;
    end;

  case GET_REQ, AMO_REQ:
    assert isundefined(open_cmd) "head inside an open packet";
    resync := false;
    rsp.cmd := p.cmd;
    rsp.ctx := p.ctx;
    rsp.inc := p.inc;
    rsp.tag := p.tag;
    rsp.gen := p.gen;
    rsp.life := tctx[p.ctx].life;
    if !accept then
      rsp.stage := REFUSE;
    else
      tctx[p.ctx].inbound := tctx[p.ctx].inbound + 1;
      if p.ptype = GET_REQ then
        rsp.stage := GET_SEND;
        rsp.chunk := 0;
      else
        rsp.stage := AMO_WAIT;
      end;
    end;

  else
    error "unexpected packet on the request channel";
  end;
end;

rule "completer chunk checks hazard table"
  !HAZARD_SINGLE_UPDATE & chunk_count > 0 & !chunks[0].checked
  & (!chunks[0].on_word | !hazard)
==>
begin
  chunks[0].checked := true;
end;

rule "completer chunk issues write"
  chunk_count > 0 & write_count < WRITE_DEPTH
  & ((HAZARD_SINGLE_UPDATE & (!chunks[0].on_word | !hazard))
     | (!HAZARD_SINGLE_UPDATE & chunks[0].checked))
==>
begin
  writes[write_count].cmd := chunks[0].cmd;
  writes[write_count].on_word := chunks[0].on_word;
  write_count := write_count + 1;
  pop_chunk();
end;

rule "completer write lands"
  write_count > 0
==>
var s: 0..SLOTS-1;
begin
  s := slot_of(writes[0].cmd);
  assert live(slots[s].ctx, slots[s].life) "write after its context was torn down";
  if writes[0].on_word then
    if !isundefined(last_put) then
      assert last_put < writes[0].cmd "puts to one word land out of order";
    end;
    last_put := writes[0].cmd;
    if !isundefined(touched) then
      touched := true;
    end;
  end;
  slots[s].writes := slots[s].writes - 1;
  pop_write();
end;

rule "completer retires slot"
  slot_count > 0 & slots[0].complete & slots[0].writes = 0
  & response.count < RESPONSE_LIMIT
==>
begin
  alias s: slots[0] do
    assert !target_work_of(s.cmd) "notification before the data's B";
    if s.refused | s.failed then
      push(response, packet(NACK, s.ctx, s.inc, s.tag, s.gen, s.cmd));
    else
      push(response, packet(ACK, s.ctx, s.inc, s.tag, s.gen, s.cmd));
    end;
    if !s.refused then
      tctx[s.ctx].inbound := tctx[s.ctx].inbound - 1;
    end;
  end;
  pop_slot();
end;

-- target responder and hazard table

ruleset read_error: boolean do
  rule "responder sends get chunk"
    rsp.stage = GET_SEND & response.count < RESPONSE_LIMIT
  ==>
  var p: Packet;
  begin
    if read_error then
      push(response, packet(NACK, rsp.ctx, rsp.inc, rsp.tag, rsp.gen, rsp.cmd));
      tctx[rsp.ctx].inbound := tctx[rsp.ctx].inbound - 1;
      responder_idle();
    else
      assert live(rsp.ctx, rsp.life) "read after its context was torn down";
      p := packet(GET_RSP, rsp.ctx, rsp.inc, rsp.tag, rsp.gen, rsp.cmd);
      p.chunk := rsp.chunk;
      push(response, p);
      if rsp.chunk = 1 then
        tctx[rsp.ctx].inbound := tctx[rsp.ctx].inbound - 1;
        responder_idle();
      else
        rsp.chunk := 1;
      end;
    end;
  end;
end;

rule "atomic checks completer writes"
  !HAZARD_SINGLE_UPDATE & rsp.stage = AMO_WAIT & !word_write_issued()
==>
begin
  rsp.stage := AMO_CHECKED;
end;

rule "atomic enters hazard table and reads"
  !hazard
  & ((HAZARD_SINGLE_UPDATE & rsp.stage = AMO_WAIT & !word_write_issued())
     | (!HAZARD_SINGLE_UPDATE & rsp.stage = AMO_CHECKED))
==>
begin
  assert live(rsp.ctx, rsp.life) "atomic after its context was torn down";
  hazard := true;
  touched := false;
  rsp.stage := AMO_WRITE;
end;

rule "atomic write completes"
  rsp.stage = AMO_WRITE
==>
begin
  assert !touched "another write landed inside an atomic";
  assert live(rsp.ctx, rsp.life) "atomic after its context was torn down";
  undefine touched;
  hazard := false;
  rsp.stage := AMO_RESPOND;
end;

rule "atomic responds"
  rsp.stage = AMO_RESPOND & response.count < RESPONSE_LIMIT
==>
begin
  push(response, packet(AMO_RSP, rsp.ctx, rsp.inc, rsp.tag, rsp.gen, rsp.cmd));
  tctx[rsp.ctx].inbound := tctx[rsp.ctx].inbound - 1;
  responder_idle();
end;

rule "responder refuses request"
  rsp.stage = REFUSE & response.count < RESPONSE_LIMIT
==>
begin
  push(response, packet(NACK, rsp.ctx, rsp.inc, rsp.tag, rsp.gen, rsp.cmd));
  responder_idle();
end;

-- target teardown, enable and reset

ruleset c: Ctx do
  rule "target teardown starts"
    teardowns_left > 0 & tctx[c].enabled & !tctx[c].teardown
  ==>
  begin
    teardowns_left := teardowns_left - 1;
    tctx[c].teardown := true;
  end;

  rule "target teardown completes"
    tctx[c].teardown & tctx[c].inbound = 0
  ==>
  begin
    tctx[c].teardown := false;
    tctx[c].enabled := false;
  end;

  rule "target context enabled again"
    !tctx[c].enabled & !tctx[c].teardown & tctx[c].life < LIVES - 1
  ==>
  begin
    tctx[c].enabled := true;
    tctx[c].life := tctx[c].life + 1;
  end;
end;

rule "target node reset"
  resets_left > 0
==>
begin
  resets_left := resets_left - 1;
  for c: Ctx do
    tctx[c].enabled := false;
    tctx[c].teardown := false;
    tctx[c].inbound := 0;
  end;
  undefine slots;
  slot_count := 0;
  undefine chunks;
  chunk_count := 0;
  undefine writes;
  write_count := 0;
  undefine open_cmd;
  resync := true;
  responder_idle();
  hazard := false;
  undefine touched;
end;

-- end of run and invariants

rule "all commands ended"
  quiet()
==>
begin
end;

invariant "pending command is held by the queue or a tag"
  forall i: CmdId do
    (i < issued & outcome[i] = PENDING) ->
      ((queue_valid & queue_cmd = i)
       | exists t: TagId do tags[t].busy & tags[t].cmd = i endexists)
  endforall;

invariant "busy tag belongs to a pending command"
  forall t: TagId do
    tags[t].busy -> outcome[tags[t].cmd] = PENDING
  endforall;
