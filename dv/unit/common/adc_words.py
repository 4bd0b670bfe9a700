def write_adc_words(f, lanes, words, spc):
    # one line per lane and word, lanes xi xq yi yq, sample 0 in the low byte
    for w in range(words):
        for lane in range(4):
            word = 0
            for j in range(spc):
                word |= (int(lanes[lane][w * spc + j]) & 0xFF) << (8 * j)
            f.write(f"{word:0{spc * 2}x}\n")
