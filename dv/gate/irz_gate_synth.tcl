# keep_hierarchy needs a cost for every black box, and the block array has no liberty cell
setattr -mod -set gate_cost_equivalent 1 =irz_block_array
