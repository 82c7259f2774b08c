# Kept sub-modules

# Mark every instance module of each kept name
# Slang names the module of every instance NAME$PATH, so each name is matched with that suffix.
# A name that matches nothing stops synthesis, because the report would count it as own logic.
foreach name $::env(SYNTH_KEEP_NAMES) {
  select -assert-min 1 "${name}\$*"
  setattr -mod -set keep_hierarchy 1 "${name}\$*"
}
