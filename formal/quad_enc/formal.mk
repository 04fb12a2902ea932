# quad_enc proofs (SymbiYosys, k-induction): counting and wrap flags per filtered sample, one
# compare pulse per crossing, the APB slave's refusal rules. Included by formal/formal.mk.
FORMAL_PROOFS += qe_count qe_cmp qe_apb
qe_count.sby := formal/quad_enc/qe_count.sby
qe_cmp.sby := formal/quad_enc/qe_cmp.sby
qe_apb.sby := formal/quad_enc/qe_apb.sby
