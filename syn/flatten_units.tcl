# Flatten the top-level units into hgm_top and keep every module below them.
# A unit's interface port spans the whole array of drain flags and fault
# records while the unit drives only its own slice, so a unit kept as a module
# would also drive the slices of every other unit.
setattr -mod -set keep_hierarchy 1 *
setattr -mod -unset keep_hierarchy {*$hgm_top.u_*}
setattr -mod -set keep_hierarchy 1 {*$hgm_top.u_*.*}
flatten
