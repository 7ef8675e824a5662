-F common/olm_common.f
-F ingress/olm_ingress.f
-F alloc/olm_alloc.f
-F seq/olm_seq.f
-F gram/olm_gram.f
-F inv/olm_inv.f
-F wform/olm_wform.f
-F wstore/olm_wstore.f
-F kbest/olm_kbest.f
-F apply/olm_apply.f
-F ulapply/olm_ulapply.f
-F dlapply/olm_dlapply.f
-F regs/olm_regs.f
top/olm_top.sv
