# Units right under the top and their own submodules stay separate modules, so
# the cell report can count each one
set top $::env(DESIGN_NAME)
setattr -mod -set keep_hierarchy 1 "*\$$top.*"
