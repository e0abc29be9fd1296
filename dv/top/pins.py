# Pin reads for per-cycle watchers

# The watchers read the simulator's bit string and build no Logic or LogicArray for the
# common 0/1 values, because that construction costs more than the read itself. Any other
# string goes through handle.value, so unknown and weak values give what they always gave.


def text(signal):
    """Bit string of a signal, most significant bit first."""
    return signal._handle.get_signal_val_binstr()


def bit(signal):
    """1 when a one-bit signal is 1, else 0; unknown reads as 0."""
    value = signal._handle.get_signal_val_binstr()
    if value == "1":
        return 1
    if value == "0":
        return 0
    value = signal.value
    return int(value) if value.is_resolvable else 0


def known(signal):
    """Integer value of a signal, or None when it is not resolvable."""
    bits = signal._handle.get_signal_val_binstr()
    try:
        return int(bits, 2)
    except ValueError:
        value = signal.value
        return int(value) if value.is_resolvable else None


def unsigned(signal):
    """Integer value of a signal; raises ValueError when it is not resolvable, as int() does."""
    bits = signal._handle.get_signal_val_binstr()
    try:
        return int(bits, 2)
    except ValueError:
        return int(signal.value)


def resolved(value):
    """Integer of a sampled LogicArray, or None when it is not resolvable."""
    try:
        return int(str(value), 2)
    except ValueError:
        return int(value) if value.is_resolvable else None
