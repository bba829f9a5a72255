# Keep each unit under coc_top as its own module, for area and paths by unit
setattr -mod -set keep_hierarchy 1 coc_top/c:u_* %M
