tn_arb
~~~~~~

tn_arb grants one SQ a cycle from the 129-bit pending vector of tn_qtab. A
grant is a QID and a count, held in a register until tn_sqf takes it. In the
cycle a grant is taken we already pick the next one, and we leave the taken
SQ out of that pick because its pending bit only drops a cycle later, when
tn_qtab has set its granted bit. In round robin a pending bit that rises in
cycle 0 is shown as a grant in cycle 1.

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
its weight plus one (HPW, MPW, LPW are zero based) and loses the grant count
on every grant from the class. We serve the first of high, medium and low
that has a pending SQ and credit left. When no class with a pending SQ has
credit left, all three credits are loaded again. Inside each class the
round robin above runs with its own pointer.

The class for a cycle is chosen in the cycle before from the pending vector
and the credits, and kept in a register. This takes the class masks and
their OR over 129 bits out of the pick path. It also means that a class
whose only pending SQ was just granted can be chosen for one cycle with
nothing to pick, and that the first grant after the pending vector was empty
comes a cycle later than in round robin.

The arbiter is work conserving. A class is passed over while all its SQs
wait for their reserve reply, so the weights set the shares only when every
class has more pending SQs than grants in flight. With eight SQs in each of
high, medium and low, weights 4, 2 and 1 and a grant taken every other cycle,
the shares come out at 4:2:1.

Grant count
^^^^^^^^^^^

The count is the arbitration burst, limited to the 8 entries of one fetch.

=====  =====
AB     Count
=====  =====
0      1
1      2
2      4
3-7    8
=====  =====

tn_sqf may clip the count further by its free tags, and tn_qtab by what the
SQ holds.

Clear, power and checks
^^^^^^^^^^^^^^^^^^^^^^^

``clr_i`` drops the grant and resets the pointers, credits and class.
``busy_o`` is the grant register's valid. The clock otherwise runs on any
pending bit, which is when the class and the credits need to move.
Assertions check the grant handshake, the count range, that a grant was
pending when picked and that the SQ taken in a cycle is not picked again in
the same cycle.
