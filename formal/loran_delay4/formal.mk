# loran_delay4 proofs (SymbiYosys): every lag word of the three pairs written back exactly once
# per sample, and the interpolator's divider and publish schedule. Included by formal/formal.mk.
FORMAL_PROOFS += ld4_corr_sweep ld4_interp_div
ld4_corr_sweep.sby := formal/loran_delay4/ld4_corr_sweep.sby
ld4_interp_div.sby := formal/loran_delay4/ld4_interp_div.sby
