-F map/bind.f
-F blk/bind.f
-F dump/bind.f
-F nrg/bind.f
