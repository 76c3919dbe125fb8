-F qtab.f
-F hif.f
-F sqf.f
-F cq.f
