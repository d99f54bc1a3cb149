# The three reset synchronizers stay separate modules, so the copies of every
# triplicated register keep three different reset nets and cannot be merged.
setattr -mod -set keep_hierarchy 1 sl_rst_sync*
