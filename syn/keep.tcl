# Keep the hierarchy of the modules named in SYN_KEEP

# Mark every module whose name starts with a listed name, so that each
# instance of a parameterized module stays a module of its own
foreach name $::env(SYN_KEEP) {
  setattr -mod -set keep_hierarchy 1 "${name}*"
}
