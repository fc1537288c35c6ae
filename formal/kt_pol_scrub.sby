[tasks]
base
step_view step
step_order step
step_limit step
step_dead step
step_choice step
step_meter step
step_mono step
step_displaced step
step_outcome step
step_range step
step_set0 step step_sets
step_set1 step step_sets
step_set2 step step_sets
step_set3 step step_sets
step_pairs step
reach_scrub reach
reach_scrub_met reach
reach_shared reach

[options]
base: mode bmc
base: depth 4
step: mode bmc
step: depth 1
reach: mode bmc
reach: depth 8
reach: expect fail

[engines]
smtbmc bitwuzla

[script]
base: read_slang --no-synthesis-define -DKT_FORMAL --top kt_pol_scrub_formal kt_pkg.sv kt_pol_pkg.sv kt_pol_scrub_formal.sv
step: read_slang --no-synthesis-define -DKT_FORMAL -DKT_SCRUB_STEP --top kt_pol_scrub_formal kt_pkg.sv kt_pol_pkg.sv kt_pol_scrub_formal.sv
reach: read_slang --no-synthesis-define -DKT_FORMAL -DKT_SCRUB_REACH --top kt_pol_scrub_formal kt_pkg.sv kt_pol_pkg.sv kt_pol_scrub_formal.sv
prep -top kt_pol_scrub_formal
flatten
step_order: chformal -assume -remove c:*assume_sets c:*assume_pairs
step_mono: chformal -assume -remove c:*assume_sets c:*assume_pairs
step_choice: chformal -assume -remove c:*assume_sets c:*assume_pairs
step_limit: chformal -assume -remove c:*assume_sets c:*assume_pairs
step_dead: chformal -assume -remove c:*assume_sets c:*assume_pairs
step_dead: chformal -assert2assume c:*step_order c:*step_limit
step_choice: chformal -assert2assume c:*step_view c:*step_order c:*step_limit c:*step_dead
step_meter: chformal -assert2assume c:*step_order c:*step_limit c:*step_dead c:*step_choice
step_displaced: chformal -assert2assume c:*step_order c:*step_limit c:*step_dead c:*step_choice
step_outcome: chformal -assert2assume c:*step_order c:*step_limit c:*step_dead c:*step_choice c:*step_meter
step_range: chformal -assert2assume c:*step_order c:*step_limit c:*step_dead c:*step_choice c:*step_meter
step_sets: chformal -assert2assume c:*step_order c:*step_limit c:*step_dead c:*step_choice c:*step_meter c:*step_mono c:*step_displaced
step_pairs: chformal -assert2assume c:*step_order c:*step_limit c:*step_dead c:*step_choice c:*step_meter c:*step_mono
step_view: chformal -assert -remove t:$check c:*step_view %d
step_view: select -assert-count 1 c:*step_view
step_order: chformal -assert -remove t:$check c:*step_order %d
step_order: select -assert-count 1 c:*step_order
step_limit: chformal -assert -remove t:$check c:*step_limit %d
step_limit: select -assert-count 1 c:*step_limit
step_dead: chformal -assert -remove t:$check c:*step_dead %d
step_dead: select -assert-count 1 c:*step_dead
step_choice: chformal -assert -remove t:$check c:*step_choice %d
step_choice: select -assert-count 1 c:*step_choice
step_meter: chformal -assert -remove t:$check c:*step_meter %d
step_meter: select -assert-count 1 c:*step_meter
step_mono: chformal -assert -remove t:$check c:*step_mono %d
step_mono: select -assert-count 1 c:*step_mono
step_displaced: chformal -assert -remove t:$check c:*step_displaced %d
step_displaced: select -assert-count 1 c:*step_displaced
step_outcome: chformal -assert -remove t:$check c:*step_outcome %d
step_outcome: select -assert-count 1 c:*step_outcome
step_range: chformal -assert -remove t:$check c:*step_range %d
step_range: select -assert-count 1 c:*step_range
step_set0: chformal -assert -remove t:$check c:*set?0?.step_set %d
step_set0: select -assert-count 1 c:*set?0?.step_set
step_set1: chformal -assert -remove t:$check c:*set?1?.step_set %d
step_set1: select -assert-count 1 c:*set?1?.step_set
step_set2: chformal -assert -remove t:$check c:*set?2?.step_set %d
step_set2: select -assert-count 1 c:*set?2?.step_set
step_set3: chformal -assert -remove t:$check c:*set?3?.step_set %d
step_set3: select -assert-count 1 c:*set?3?.step_set
step_pairs: chformal -assert -remove t:$check c:*step_pair %d
step_pairs: select -assert-count 4 c:*step_pair
reach_scrub: chformal -assert -remove t:$check c:*reach_scrub_way %d
reach_scrub_met: chformal -assert -remove t:$check c:*reach_scrub_met %d
reach_shared: chformal -assert -remove t:$check c:*reach_shared_full %d
opt_clean

[files]
../rtl/kt_assert.svh
../rtl/kt_pkg.sv
../rtl/kt_pol_pkg.sv
kt_pol_rules.svh
kt_pol_scrub_formal.sv
