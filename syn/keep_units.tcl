# Units kept as modules of their own

# Mark every unit instance of the top for keeping. Slang names a unit after its
# instance path (itz_trk$itz_gnss.u_trk), and ABC then maps one unit at a time
# instead of the flattened design in one call.
foreach unit {fe rsmp code fft cacq facq trk loop sync meas host} {
  setattr -mod -set keep_hierarchy 1 "itz_${unit}\$*"
}
