"""Raised when a litmus run observed a final state that sequential consistency forbids."""


class LitmusFailure(AssertionError):
    def __init__(self, result):
        self.result = result
        super().__init__(result.summary())
