// Binds the interpolator checker to every ld4_interp instance: every checker port has the
// name of the unit's port or internal net it watches (div_load, div_done).
bind ld4_interp ld4_interp_chk #(.NS_PER_SAMPLE(NS_PER_SAMPLE)) u_ld4_interp_chk (.*);
