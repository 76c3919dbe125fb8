tn_arb
~~~~~~

tn_arb grants one SQ a cycle from the 129-bit pending vector of tn_qtab. A
second vector from tn_qtab marks the SQs that hold entries and wait for the
reserve reply of a grant already taken, which weighted round robin needs to
keep a class's turn. A grant is a QID and a count, held in a register until
tn_sqf takes it. In the cycle a grant is taken we already pick the next one,
and we leave the taken SQ out of that pick because its pending bit only
drops a cycle later, when tn_qtab has set its granted bit. In round robin a pending bit that rises in
cycle 0 is shown as a grant in cycle 1.

A grant is shown only while its SQ is pending. If the SQ leaves the pending
vector before tn_sqf takes the grant (the I/O tags ran out, fetch stopped or
its CQ is blocked), we withdraw the grant and put the class pointer and the
credits back as they were before the pick, with any credit returned in the
meantime, so the SQ keeps its turn. The cycle of the withdrawal picks
nothing. Without this, a pick made ahead could reach tn_sqf after the last
tag had gone and end as a reserve of nothing. With the tags full this fell
in step with the rounds, and the same low-priority SQs (every other one)
lost their turn each time.

The RTL is ``tn_arb`` (classes, credits and the grant register) and
``tn_arb_pick`` (the two-level search).

Round robin
^^^^^^^^^^^

With CC.AMS = 0 every SQ, the admin SQ included, is one class. We keep the
last SQ granted and pick the first pending SQ after it, with wrap. A flat
search over 129 bits does not fit the cycle, so ``tn_arb_pick`` cuts the
vector into nine groups of 16 with an any bit per group and searches in
this order:

1. the pointer's own group, above the pointer,
2. the first group after the pointer's group that has a pending SQ,
3. the first group that has a pending SQ, from group 0.

The groups only speed up the search. The order is the same as a flat round
robin, so every pending SQ gets one grant per round however the pending SQs
fall into groups. For example, with SQs 1 to 15 and SQ 100 pending, SQ 100
gets one grant in 16 like every other, although it is alone in its group.
With SQs 1 to 64 always pending, each gets one grant in 64.

Weighted round robin
^^^^^^^^^^^^^^^^^^^^

With CC.AMS = 1 (``arb_cfg_i.wrr``) the classes are taken in this order:

1. the admin SQ,
2. the urgent class,
3. the high, medium and low classes by weight credit.

Each of the high, medium and low classes has a credit that is loaded with
its weight, which is the field plus one (HPW, MPW and LPW are zero based).
A grant from the class takes its count from the credit. We serve the first
of high, medium and low that has an SQ present and credit left, where an SQ
is present while it is pending or waits for its reserve reply. When no class
with an SQ present has credit left, all three credits are loaded again.
Inside each class the round robin above runs with its own pointer. The
admin SQ is a class of its own and moves no pointer.

The credits count entries fetched. A grant is charged its full count when
it is picked, and tn_sqf sends back on ``refund`` the entries that were
granted and not reserved, cut by the tags left in the pool or by tn_qtab
(what the SQ holds, the wrap point, the CQ room). The return goes to the
class of the SQ, whose priority the arbiter already has. It can arrive after
the credits were loaded again, and it then adds to the new round, so a class
makes up in the next round what it missed in this one. For example, with a
burst of 8 and weights 8, 4 and 2, a round with every SQ full is one grant of
8 from a high SQ, one of 4 from a medium SQ and one of 2 from a low SQ, which
gives shares of 0.571, 0.286 and 0.143. If the high grant gets only 3 tags,
5 entries come back and the high class is served again before the reload.

The class for a cycle is chosen in the cycle before from the SQs present
and the credits, and kept in a register. This takes the class masks and
their OR over 129 bits out of the pick path. The pick itself still searches
the pending vector only. The first grant after the pending vector was empty
comes a cycle later than in round robin.

The next class and credits depend on whether a pick is made in this cycle,
because a pick takes its count from the class credit, and the pick is the
last signal of the cycle to settle. We therefore work out the class and the
credits both with and without a pick and let ``load`` choose between them
at the register inputs, which keeps the credit compare and the reload
decision off the pick path.

Waiting for the reserve reply
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

tn_qtab takes an SQ out of the pending vector from the grant handshake until
the reserve reply, which comes four cycles later at the earliest. Because a waiting SQ stays
present, its class keeps its turn, and the arbiter grants nothing while the
chosen class has no pending SQ. The arbiter waits in the same way for the
admin SQ and for the urgent class, so a lower class never takes a grant
while they hold entries that can be fetched. Once the reply comes, the SQ is pending again if
it still holds entries, or leaves the class if the grant took its last ones.

For example, take SQ 1 high, SQ 2 medium and SQ 3 low, all full, burst 1
and weights 4, 2 and 2. The grants go 1, 1, 1, 1, 2, 2, 3, 3 and then start
again, so the shares are 0.50, 0.25 and 0.25 whatever the reply latency or
the pace of freed tags. A class with a single SQ gets at most one grant
every six cycles. The reserve leaves tn_sqf a cycle after the handshake,
its reply clears the granted bit three cycles later, and the pick and the
grant register take two more. With more SQs in the class the others fill
those cycles.

The wait always ends. tn_qtab takes a reserve ahead of every source but the
admin load and doorbells and answers it within 8 cycles, and the waiting
vector takes the same gates as the pending vector, so fetch stop, an
empty tag pool, a deleted SQ and ``clr_i`` all take the SQ out of it. A
blocked SQ is never waiting, as its CQ turned it away in the reply itself.
Round robin ignores the waiting vector and stays work conserving.

Grant count
^^^^^^^^^^^

The count is the arbitration burst, limited to the 8 entries of one fetch.

=====  =====
AB     Burst
=====  =====
0      1
1      2
2      4
3-7    8
=====  =====

A grant from the high, medium or low class is cut to the credit its class
has left, and to the class weight. The weight only matters after the
weights are lowered in the middle of a round, when the credit can exceed it.
The count and the credit are taken from registers and the settings, so the
compare stays off the pick path.

tn_sqf may clip the count further by its free tags, and tn_qtab by what the
SQ holds. Both cuts come back as credit, as described above. A credit
stays below the weight plus the entries of 16 fetches, and the adds
saturate at 511 in case the settings change under way.

Clear, power and checks
^^^^^^^^^^^^^^^^^^^^^^^

``clr_i`` drops the grant and resets the pointers, credits and class.
``busy_o`` is the grant register's valid, which also covers a grant that is
being withdrawn. The clock otherwise runs on any pending bit or credit
return, which is when the class and the credits need to move. It may stop
while SQs only wait, because there is nothing to pick then, and the class
register still holds the class chosen with those SQs present.

Assertions in the module check that a held grant changes only when it is
taken or withdrawn, that a grant shown is pending, the count range, that a
weighted class chosen for a pick has credit and that the count stays within
credit and weight, that a grant was pending when picked, that the SQ
taken in a cycle is not picked again in the same cycle, that no SQ is both
pending and waiting, and that in weighted round robin no other class is
picked in the cycle after the admin SQ was present, and no weighted class in
the cycle after an urgent SQ was present. The checker
``tn_arb_turn_chk`` is bound into the unit and top-level simulations and
proved on 4 SQs (formal task ``arb_turn``). It checks that a grant is taken
only for a pending SQ, that its count is within the burst and its class
weight, that no SQ is passed twice by its class pointer while it waits, and
that in weighted round robin a new grant of a lower class is shown only
when no admin or urgent SQ was present two cycles before.
