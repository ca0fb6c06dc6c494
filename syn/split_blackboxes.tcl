# Units mapped in their own runs are black boxes in the slice run, and
# keep_hierarchy needs a gate cost for every black box it meets.
foreach unit $::env(SYNTH_BLACKBOXES) {
  setattr -mod -set gate_cost_equivalent 1 =$unit
}
