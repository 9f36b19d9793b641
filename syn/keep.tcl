# Keeps the hierarchy of the units named in HND_KEEP, for the per-unit report

foreach name $::env(HND_KEEP) {
  foreach pattern [list $name "${name}\$*"] {
    setattr -mod -set keep_hierarchy 1 $pattern
  }
}
