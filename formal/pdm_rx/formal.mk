# pdm_rx proofs: output cadence and PDM clock (timing unit and frame sequencer) at three
# settings of DIV and R, and with two lines; D and everything else free.
FORMAL_PROOFS += pdm_cadence pdm_cadence_k48 pdm_cadence_small pdm_cadence_l2
pdm_cadence.sby := formal/pdm_rx/pdm_cadence.sby
pdm_cadence_k48.sby := formal/pdm_rx/pdm_cadence_k48.sby
pdm_cadence_small.sby := formal/pdm_rx/pdm_cadence_small.sby
pdm_cadence_l2.sby := formal/pdm_rx/pdm_cadence_l2.sby

# The timing unit and sequencer for every legal DIV, R and D (phase and period counters,
# frame edges, the set exactly LAT after a computing frame): the slowest proof (about 100 s).
FORMAL_PROOFS += pdm_cadence_gen
pdm_cadence_gen.sby := formal/pdm_rx/pdm_cadence_gen.sby
