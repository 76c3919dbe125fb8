Internal channels
-----------------

The units talk through the channels below, all declared in ``tn_pkg`` and
wired in ``tn_top``. A channel with a ready follows the valid/ready rule of
the ports. A response channel without a ready must be taken in the cycle it
is valid, and its responses come in request order. Every unit has
``clk_i`` (its own gated clock), ``rst_ni``, ``clr_i`` (the one-cycle
controller clear) and ``busy_o``. A unit raises ``busy_o`` whenever it has
work of its own: a valid it is presenting, a RAM read in flight, a timer
running or a pipeline stage full. Waiting for a response from another unit
or from a port is not busy, because the response's valid wakes the unit. An
input whose level the unit samples into a register, and whose change it
must see, is compared with that register and the difference counted as busy.

=========  ===========  ============  ========================================
Channel    From, to     Payload       Rules
=========  ===========  ============  ========================================
db         regs, qtab   db_evt_t      Doorbell writes in BAR0 order.
dberr      qtab, regs   dberr_t       One-cycle pulse per dropped doorbell.
grant      arb, sqf     grant_t       qid and a count of 1 to 8. qtab sets
                                      the SQ's granted bit on the handshake.
                                      Valid is high only while the SQ is
                                      pending, and may fall without a
                                      handshake when the SQ leaves the
                                      pending vector.
refund     sqf, arb     grant_t       Entries of a grant that were not
                                      reserved (count 1 to 8), sent the cycle
                                      after the reserve reply. No ready.
rsv        sqf, qtab    rsv_req_t     Reserve up to max_count entries of an
                                      SQ for fetch table entry fidx.
rsv_rsp    qtab, sqf    rsv_rsp_t     count (0 to 8), first entry index
                                      (head), its host address and the CQID.
                                      Clears the granted bit. count 0 means
                                      nothing is issued.
fdone      sqf, qtab    fdone_t       Advance the consumed head by count.
                                      Sent per SQ in fetch order, only after
                                      the fetch and every older fetch of the
                                      SQ has arrived.
sqe        sqf, cmd     sqe_msg_t     One fetched SQE with its tag, SQID and
                                      fetch sequence number.
cinfo      sqf, cq      cinfo_wr_t    Completion info by tag, sent no later
                                      than the matching sqe. No ready.
tag_free   cq, sqf      tag_t         Tag returned after its CQE was issued
                                      (or the command was dropped by a
                                      controller clear, which resets the
                                      free lists instead).
qop        cmd, qtab    qop_req_t     Create I/O SQ or CQ after the field
                                      checks. Response ``qop_rsp`` is the
                                      status (success, Invalid Queue
                                      Identifier if it exists, Completion
                                      Queue Invalid for an SQ whose CQ does
                                      not exist).
prp        cmd, prp     prp_req_t     One request per command with data, or
                                      per firmware transfer, in dispatch
                                      order. ``sgl`` set means prp1 and prp2
                                      hold SGL1.
prpc       prp, cmd     prp_chunk_t   Records of each 4 KiB chunk of the
                                      request, in order, each with up to
                                      two host segments. ``more`` says that
                                      another record of the same chunk
                                      follows (SGL only). ``last`` marks the
                                      request's final record. A bad status
                                      ends the request.
prp_skip   cmd, prp     tag_t         The request at the head of prpc is
                                      abandoned. tn_prp sends one final
                                      record with ``last`` once none of its
                                      list or segment reads is outstanding.
dmac       cmd, dma     dma_chunk_t   One piece of a chunk: slot, buffer
                                      address of the piece's first byte,
                                      host segments, and ``more`` on every
                                      piece but the chunk's last. A closing
                                      piece ends a chunk cut short. h2c =
                                      host to buffer.
dgo        cmd, dma     dma_go_t      Start the buffer to host move of a
                                      filled c2h slot, or with ``drop`` free
                                      the slot's pieces without a move.
                                      tn_dma takes it in the cycle it is
                                      valid (one queued move or drop per
                                      slot), so a back-end response never
                                      waits for the data mover.
devt       dma, cmd     dma_evt_t     One event per chunk, after all of its
                                      pieces. h2c: the slot is filled (all
                                      buffer writes answered, all host reads
                                      returned). c2h: the last host burst is
                                      issued and every buffer read returned.
                                      With ``drop``: the slot's drop is done
                                      and the slot may be reused.
cancel     cmd, ctl     tag_t         Cancel-one for an aborted command.
                                      tn_ctl puts it on ``be_cancel_o``.
                                      The command completes only after
                                      the handshake.
cpl        cmd, cq      cpl_req_t     Completion request. Sent only when
                                      every chunk is done and no host read
                                      issued for the command is outstanding.
cqp        cq, qtab     cqp_req_t     Post attempt on a CQ. ``cqp_rsp`` says
                                      ok with the entry address, phase,
                                      vector and IEN, or full. A failed post
                                      sets the CQ's waiting bit in the same
                                      operation.
sqh        cq, qtab     sqh_req_t     Read an SQ's consumed head (dec = 0),
                                      or decrement its outstanding count
                                      after a successful post (dec = 1).
                                      Only dec = 0 gets an ``sqh_rsp``.
drain      qtab, cq     qid_t         A head doorbell found the CQ's waiting
                                      bit set and cleared it.
cq_parked  cq, qtab     bit per CQ    The CQ has parked completions.
irq        cq, irq      vec_t         A CQE with IEN set has been issued.
hrd        sqf, prp,    hrd_req_t     Host read, byte address and beats
           dma to hif                 minus one, with the client's context.
hrdb       hif to each  hrd_beat_t    Read data with the request's context,
           client                     in order per request. A client's
                                      ready holds back only its own beats.
hwr, hwrb  dma, cq,     hwr_req_t,    Host write: the request, then exactly
           irq to hif   hwr_beat_t    len + 1 beats. The client raises the
                                      request only with every beat in hand.
                                      A request accepted earlier is issued on
                                      AW earlier.
rb         regs to      rb_req_t,     Register access, one at a time. The
           qtab, cmd,   rb_rsp_t      target answers with ``rsp_valid`` one
           ctl, irq                   or more cycles after the handshake.
=========  ===========  ============  ========================================

Register bus addresses are the byte offsets of the port the access came
from. tn_irq receives both BAR0 offsets 0x2000 to 0x3FFF (host) and APB
offsets 0x0200 to 0x03FF (firmware), which do not overlap.

Rules the channel table leaves out:

- A reserve is sent only for an SQ whose grant was taken, and before any
  other reserve of that SQ. tn_qtab checks this.
- At reserve, a CQ's commands in flight (reserved and not yet posted) may
  exceed its free entries by at most 7, so one full CQ cannot hold every
  tag. The count granted is cut to fit, and an SQ whose CQ has no room
  leaves the pending vector. Free entries are the CQ size minus one minus
  the entries posted and not released by the head doorbell.
- An SQ whose CQ is waiting or has parked completions gets a zero-count
  reserve and leaves the pending vector. It comes back when its own CQ
  takes a head doorbell, is created or loses its last parked completion,
  and stays out while any other CQ does so.
- Where a doorbell is invalid for several reasons, the reported reason is
  the first of: no queue, value out of range, CQ head past the tail.
- Create I/O SQ with CQID 0, or with a CQ that does not exist, completes
  with Completion Queue Invalid. tn_qtab makes this check.
- While ``cpl_en`` is low, tn_cq takes completion requests and drops them.
  It sends no CQE, no MSI-X, no post and no tag back, because the
  controller clear that follows resets the free lists.
- Drain events of different CQs may arrive in any order. Two drain events
  of one CQ that meet before the first is taken arrive as one.
- tn_hif accepts an ``hrd`` request only while the client's own buffer in
  tn_hif has room for every beat of the read, counting the beats of its reads
  still in flight. A client may hold its ``hrdb`` ready low for any time.
  That stops its own beats and, once its buffer is full, its own requests,
  and never the beats or requests of another client.
- Reserved bits of a queue-table word read as zero, and a write to a
  read-only field is ignored without PSLVERR. An SQ's outstanding count is
  at most the I/O tag count.

Chunk pieces
~~~~~~~~~~~~

A PRP chunk is always one record and one dmac piece. An SGL chunk made of
several data blocks can take several records, because a record carries at
most two host segments, and tn_cmd sends each record as one dmac piece of
the chunk's slot. The piece's ``buf_addr`` is the slot address plus the
chunk bytes of the pieces before it. Every piece but the chunk's last has
``more`` set. Pieces other than a closing piece carry success status.

These rules hold on the dmac, dgo and devt channels:

- The pieces of one chunk are sent back to back, with no piece of another
  chunk between them, so tn_dma has at most one chunk part way in.
- A read chunk's back-end descriptor is sent only after tn_dma has taken the
  chunk's last piece, so a ``dgo`` never names a slot that is still being
  entered.
- When an error record ends a request part way through a chunk, tn_cmd sends
  a closing piece for that chunk: ``more`` clear, both segment lengths zero
  and the error status. tn_dma ends an h2c chunk with one devt of that
  status once the host reads of its earlier pieces are back and their buffer
  writes answered. A c2h chunk so closed gets a drop.
- Every c2h slot that tn_dma has taken a piece for ends with exactly one
  ``dgo``, either a move or a drop. A slot released without a move (an error
  or cancelled back-end response, a good response after dispatch stopped, or
  a chunk cut short) gets a drop, and tn_cmd reuses the slot only after the
  devt with ``drop`` for it.
- A c2h chunk's further pieces wait in a pool of 512 pieces, enough for a
  chunk of 1,024 four-byte data blocks. dmac waits while the pool is full.
- While ``move_en_i`` is low, tn_dma takes every c2h piece at once and
  drops it, and owes nothing for it. h2c pieces are taken as before, and
  their chunk ends with an Internal Error devt. A drop on dgo is answered by
  its devt whatever ``move_en_i`` is. The controller clear empties the pool and ends
  every move, drop and event still owed.
