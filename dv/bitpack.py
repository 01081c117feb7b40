def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def pack_array(items, bits):
    word = 0
    for index, item in enumerate(items):
        word |= (item & ((1 << bits) - 1)) << (index * bits)
    return word


def unpack_array(word, bits, count):
    return [(word >> (index * bits)) & ((1 << bits) - 1) for index in range(count)]
