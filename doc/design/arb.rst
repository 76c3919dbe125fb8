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
the reserve reply, which comes four cycles later at the earliest. In that
time the SQ is in the waiting vector and counts as present when we choose
the class. Its class therefore keeps its turn, and while the chosen class
has no pending SQ we grant nothing. The admin SQ and the urgent class are
held in the same way, so a lower class never takes a grant while they hold
entries that can be fetched. Once the reply comes, the SQ is pending again
if it still holds entries, or leaves its class if the grant took its last
ones.

Weighted round robin is therefore not work conserving. If a waiting class
were passed over, the classes below it would take grants out of turn and
the shares would drift toward equal turns (0.40, 0.33 and 0.27 for weights
4, 2 and 2 with one SQ per class). With the hold the shares follow the
weights whatever the reply latency or the pace of freed tags. For example,
take SQ 1 high, SQ 2 medium and SQ 3 low, all full, burst 1 and weights 4,
2 and 2. The grants go 1, 1, 1, 1, 2, 2, 3, 3 and then start again, so the
shares are 0.50, 0.25 and 0.25.

The cost is the idle cycles of a held class. A class with a single SQ gets
a grant only after the reply to its last one, which is at most one grant
every six cycles. The reserve leaves tn_sqf a cycle after the handshake,
its reply clears the granted bit three cycles later, and the pick and the
grant register take two more. With more SQs in the class the others fill
those cycles. A grant that took the last entries of an SQ also holds the
class until its reply. Round robin ignores the waiting vector and stays
work conserving.

The hold lasts only while an SQ of the held class is in the waiting vector,
and every way out of that vector ends it:

=========================  ====================================================
Case                       How the wait ends
=========================  ====================================================
Reserve reply              tn_sqf sends the reserve in the cycle after the
                           handshake and takes no other grant until tn_qtab
                           has taken it. tn_qtab lets only the admin load and
                           doorbells go ahead of it, holds it a cycle behind
                           an operation on the same SQ, and answers within 8
                           cycles. Every reply clears the granted bit,
                           whatever its count.
CQ full or out of room     The reply that finds no room sets the blocked bit
                           as it clears the granted bit, so the SQ is neither
                           pending nor waiting.
Fetch stop, no tags left   Fetch stop takes every SQ out of the waiting
                           vector, and an empty I/O pool takes out the I/O
                           SQs. An empty admin pool leaves the admin SQ
                           waiting, because only its own grant can have
                           emptied it and the reply may give tags back. The
                           reserve is already out and its reply still clears
                           the granted bit.
SQ deleted                 Exists clears, which takes the SQ out of both
                           vectors, and the reserve in flight gets a count of
                           0. An SQ created again before that reply waits
                           until it comes.
``clr_i``                  tn_qtab, tn_sqf and tn_arb clear their granted
                           bits, fetch table and class together.
Grant withdrawn            The grant was never handed over, so its SQ never
                           waited.
CC.AMS changed             Round robin takes no class mask, so the hold ends
                           in the cycle AMS becomes 0. The class is chosen
                           the same way in both modes.
=========================  ====================================================

The I/O SQs must not keep waiting through an empty I/O pool the way the
admin SQ does. An empty I/O pool takes every I/O SQ out of both vectors at
once, so no lower class gets ahead, and the credits see no class at all
until tags come back. If the SQs with a grant out stayed, they would be
the only I/O SQs present, and the reload rule would fire as soon as their
own classes ran out of credit while the hidden classes still had theirs.
With weights 1, 5 and 1, one SQ per class and every I/O tag in use, the high
class then takes from half to nearly all of the fetches, where the weights
give it 0.14.

Credit returns only add credit, and the SQ taken in a cycle is still pending
in that cycle and waiting from the next, so neither opens a gap or adds a
wait. With an SQ pending, the arbiter is idle for at most the reply wait
plus two cycles, one to choose the class after the last waiting SQ of the
held class leaves and one to pick. For a reply within 8 cycles that is 10
cycles, which the formal task ``arb_hold`` proves. Doorbells ahead of the
reserve make the wait longer, but tn_sqf takes no grant of any class while
its reserve waits, so the hold adds no wait of its own.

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
picked in the cycle after the admin SQ was pending or waiting on the inputs,
and no weighted class in the cycle after an urgent SQ was. The checker
``tn_arb_turn_chk`` is bound into the unit and top-level simulations and
proved on 4 SQs (formal task ``arb_turn``). It checks that a grant is taken
only for a pending SQ, that its count is within the burst and its class
weight, that no SQ is passed twice by its class pointer while it waits, and
that in weighted round robin a new grant of a lower class is shown only
when no admin or urgent SQ was present two cycles before.
``tn_arb_hold_chk`` is bound in beside it. It checks that a grant shows in
the cycle after one in which the same SQs were pending and none waited,
and that the arbiter is never idle with an SQ pending for longer than the
reply wait plus two cycles. The simulations allow a reply wait of 12
cycles, and ``arb_hold`` proves it on 4 SQs for a wait of 8.
