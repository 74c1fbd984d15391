# Keep each unit as its own netlist module, so area and cells are reported
# per unit. slang names an elaborated instance module$path, hence the match
# on the name prefix.
foreach unit {
  ppy_ingress ppy_code_mem ppy_search ppy_correlator ppy_loops ppy_sec_sync ppy_chan_mgr ppy_host
} {
  setattr -mod -set keep_hierarchy 1 "${unit}\$*"
}
