"""The error the litmus parser raises: every unsupported or malformed construct names its
source and line, so that no part of a litmus file is silently ignored."""


class LitmusSyntaxError(ValueError):
    def __init__(self, source, line, message, text=None):
        self.source = source          # file name or "<string>"
        self.line = line              # 1-based line number
        self.message = message
        self.text = text              # the offending line, stripped, when known
        where = f"{source}, line {line}: {message}"
        if text:
            where += f"\n    {text}"
        super().__init__(where)
