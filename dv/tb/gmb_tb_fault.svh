// fault table entry from the tb_fault_* ports
gmb_fault_t tb_fault;

assign tb_fault = '{
        kind: gmb_fault_kind_e'(tb_fault_kind),
        addr_a: tb_fault_addr_a,
        bit_a: tb_fault_bit_a,
        addr_v: tb_fault_addr_v,
        bit_v: tb_fault_bit_v,
        value: tb_fault_value,
        cycles: tb_fault_cycles
    };
