# UNITS OF THE TOP AND THEIR PARTS
# Each unit and each module it instantiates keep their own module, so that
# the report can count cells per unit and ABC never maps the whole event
# builder at once. Deeper modules are still flattened by size.
set units [tee -q -s result.string select -list-mod $::env(DESIGN_NAME)/t:* %M =A:blackbox %d]
set parts [tee -q -s result.string select -list-mod $::env(DESIGN_NAME)/t:* %M %m t:* %i %M =A:blackbox %d]
foreach module [concat $units $parts] {
  setattr -mod -set keep_hierarchy 1 $module
}
